// ============================================================================
// ow_share.sv : mission and BIST sharing of the controller port
// ============================================================================

module ow_share
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          ow_cfg_if.unit        cfg,
          ow_run_if.share       run,
          ow_share_ctl_if.share ctl,
          ow_bist_axi_if.slave  bist,
          ow_axi_if.slave       tm,
          ow_axi_if.slave       cpu,
          ow_axi_if.master      ddr
);

  // ==========================================================================
  // Mode
  // ==========================================================================
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic                           offline;
  logic                           bist_flush;
  logic                           bist_ar_allowed;
  logic                           bist_aw_allowed;
  logic [      1:0]               refuse_resp;
  logic [PORTS-1:0][WEIGHT_W-1:0] weight;

  assign offline     = cfg.mode == MODE_OFFLINE;
  assign refuse_resp = offline ? RESP_SLVERR : RESP_DECERR;
  assign weight      = {cfg.weight_cpu, cfg.weight_tm};

  // ==========================================================================
  // Mission ports
  // ==========================================================================
  logic         [PORTS-1:0]                      ar_valid;
  mission_req_t [PORTS-1:0]                      ar_head;
  logic         [PORTS-1:0]                      ar_grant;
  logic         [PORTS-1:0]                      aw_present;
  logic         [PORTS-1:0]                      aw_valid;
  mission_req_t [PORTS-1:0]                      aw_head;
  logic         [PORTS-1:0]                      aw_grant;
  dispose_t     [PORTS-1:0]                      aw_dispose;
  logic         [PORTS-1:0]                      w_withheld;
  logic         [PORTS-1:0]                      w_due_withheld;
  logic         [PORTS-1:0]                      w_valid;
  logic         [PORTS-1:0]                      w_ready;
  mission_w_t   [PORTS-1:0]                      w_beat;
  logic         [PORTS-1:0]                      local_w_done;
  logic         [PORTS-1:0][   LOCAL_SLOT_W-1:0] local_w_slot;
  logic         [PORTS-1:0]                      r_valid;
  logic         [PORTS-1:0]                      r_ready;
  mission_r_t   [PORTS-1:0]                      r_beat;
  logic         [PORTS-1:0]                      b_valid;
  logic         [PORTS-1:0]                      b_ready;
  mission_b_t   [PORTS-1:0]                      b_beat;
  logic         [PORTS-1:0]                      w_taken;
  logic         [PORTS-1:0][       CREDIT_W-1:0] w_credit;
  logic         [PORTS-1:0][DISPOSE_COUNT_W-1:0] dispose_count;

  ow_share_port u_port_tm (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi           (tm),
      .ar_valid      (ar_valid[PORT_TM]),
      .ar_head       (ar_head[PORT_TM]),
      .ar_grant      (ar_grant[PORT_TM]),
      .aw_present    (aw_present[PORT_TM]),
      .aw_valid      (aw_valid[PORT_TM]),
      .aw_head       (aw_head[PORT_TM]),
      .aw_grant      (aw_grant[PORT_TM]),
      .aw_dispose    (aw_dispose[PORT_TM]),
      .w_withheld    (w_withheld[PORT_TM]),
      .w_due_withheld(w_due_withheld[PORT_TM]),
      .w_valid       (w_valid[PORT_TM]),
      .w_ready       (w_ready[PORT_TM]),
      .w_beat        (w_beat[PORT_TM]),
      .local_w_done  (local_w_done[PORT_TM]),
      .local_w_slot  (local_w_slot[PORT_TM]),
      .r_valid       (r_valid[PORT_TM]),
      .r_ready       (r_ready[PORT_TM]),
      .r_beat        (r_beat[PORT_TM]),
      .b_valid       (b_valid[PORT_TM]),
      .b_ready       (b_ready[PORT_TM]),
      .b_beat        (b_beat[PORT_TM]),
      .w_taken       (w_taken[PORT_TM]),
      .w_credit      (w_credit[PORT_TM]),
      .dispose_count (dispose_count[PORT_TM])
  );

  ow_share_port u_port_cpu (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi           (cpu),
      .ar_valid      (ar_valid[PORT_CPU]),
      .ar_head       (ar_head[PORT_CPU]),
      .ar_grant      (ar_grant[PORT_CPU]),
      .aw_present    (aw_present[PORT_CPU]),
      .aw_valid      (aw_valid[PORT_CPU]),
      .aw_head       (aw_head[PORT_CPU]),
      .aw_grant      (aw_grant[PORT_CPU]),
      .aw_dispose    (aw_dispose[PORT_CPU]),
      .w_withheld    (w_withheld[PORT_CPU]),
      .w_due_withheld(w_due_withheld[PORT_CPU]),
      .w_valid       (w_valid[PORT_CPU]),
      .w_ready       (w_ready[PORT_CPU]),
      .w_beat        (w_beat[PORT_CPU]),
      .local_w_done  (local_w_done[PORT_CPU]),
      .local_w_slot  (local_w_slot[PORT_CPU]),
      .r_valid       (r_valid[PORT_CPU]),
      .r_ready       (r_ready[PORT_CPU]),
      .r_beat        (r_beat[PORT_CPU]),
      .b_valid       (b_valid[PORT_CPU]),
      .b_ready       (b_ready[PORT_CPU]),
      .b_beat        (b_beat[PORT_CPU]),
      .w_taken       (w_taken[PORT_CPU]),
      .w_credit      (w_credit[PORT_CPU]),
      .dispose_count (dispose_count[PORT_CPU])
  );

  // ==========================================================================
  // Controller response stages
  // ==========================================================================
  logic   ddr_r_valid;
  logic   ddr_r_ready;
  ddr_r_t ddr_r;
  logic   ddr_r_in_ready;
  logic   ddr_b_valid;
  logic   ddr_b_ready;
  ddr_b_t ddr_b;
  logic   ddr_b_in_ready;
  ddr_r_t ddr_r_in;
  ddr_b_t ddr_b_in;

  assign ddr_r_in = '{
          id: ddr.rid,
          resp: ddr.rresp,
          last: ddr.rlast,
          data: ddr.rdata,
          check: ddr.ruser
      };
  assign ddr_b_in = '{id: ddr.bid, resp: ddr.bresp};

  ow_eb #(
      .WIDTH($bits(ddr_r_t))
  ) u_ddr_r_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ddr.rvalid),
      .in_ready (ddr_r_in_ready),
      .in_data  (ddr_r_in),
      .out_valid(ddr_r_valid),
      .out_ready(ddr_r_ready),
      .out_data (ddr_r)
  );

  ow_eb #(
      .WIDTH($bits(ddr_b_t))
  ) u_ddr_b_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ddr.bvalid),
      .in_ready (ddr_b_in_ready),
      .in_data  (ddr_b_in),
      .out_valid(ddr_b_valid),
      .out_ready(ddr_b_ready),
      .out_data (ddr_b)
  );

  assign ddr.rready = ddr_r_in_ready && rst_n;
  assign ddr.bready = ddr_b_in_ready && rst_n;

  // ==========================================================================
  // Tracking
  // ==========================================================================
  logic        [ READ_IDS-1:0]                                      bist_read_outstanding;
  logic        [WRITE_IDS-1:0]                                      bist_write_outstanding;
  logic                                                             bist_ar_grant;
  logic                                                             bist_aw_grant;
  logic                                                             stage_ar_valid;
  bist_req_t                                                        stage_ar;
  logic                                                             stage_aw_valid;
  bist_write_t                                                      stage_aw;

  // Per port, R side then B side
  logic        [    PORTS-1:0][ MISSION_IDS-1:0]                    ar_room;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0]                    ar_forwarded;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] ar_issue_seq;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] ar_complete_seq;
  logic        [    PORTS-1:0]                                      ar_idle;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0]                    aw_room;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0]                    aw_forwarded;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] aw_issue_seq;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] aw_complete_seq;
  logic        [    PORTS-1:0]                                      aw_idle;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] ar_outstanding;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] aw_outstanding;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0]                    ar_complete_last;
  logic        [    PORTS-1:0][ MISSION_IDS-1:0]                    b_complete_last;

  logic        [    PORTS-1:0]                                      ar_forward_grant;
  logic        [    PORTS-1:0]                                      ar_local_grant;
  logic        [    PORTS-1:0]                                      aw_forward_grant;
  logic        [    PORTS-1:0]                                      aw_local_grant;
  logic        [    PORTS-1:0]                                      r_ctrl_done;
  logic        [    PORTS-1:0][MISSION_ID_W-1:0]                    r_ctrl_done_id;
  logic        [    PORTS-1:0]                                      r_local_done;
  logic        [    PORTS-1:0][MISSION_ID_W-1:0]                    r_local_done_id;
  logic        [    PORTS-1:0]                                      b_ctrl_done;
  logic        [    PORTS-1:0][MISSION_ID_W-1:0]                    b_ctrl_done_id;
  logic        [    PORTS-1:0]                                      b_local_done;
  logic        [    PORTS-1:0][MISSION_ID_W-1:0]                    b_local_done_id;

  for (genvar p = 0; p < PORTS; p++) begin : g_track
    ow_share_track u_ar_track (
        .clk          (clk),
        .rst_n        (rst_n),
        .issue_valid  (ar_grant[p]),
        .issue_id     (ar_head[p].id),
        .issue_forward(ar_forward_grant[p]),
        .issue_last   (ar_head[p].last_fragment),
        .ctrl_done    (r_ctrl_done[p]),
        .ctrl_done_id (r_ctrl_done_id[p]),
        .local_done   (r_local_done[p]),
        .local_done_id(r_local_done_id[p]),
        .room         (ar_room[p]),
        .forwarded    (ar_forwarded[p]),
        .issue_seq    (ar_issue_seq[p]),
        .complete_seq (ar_complete_seq[p]),
        .complete_last(ar_complete_last[p]),
        .outstanding  (ar_outstanding[p]),
        .idle         (ar_idle[p])
    );

    ow_share_track u_aw_track (
        .clk          (clk),
        .rst_n        (rst_n),
        .issue_valid  (aw_grant[p]),
        .issue_id     (aw_head[p].id),
        .issue_forward(aw_forward_grant[p]),
        .issue_last   (aw_head[p].last_fragment),
        .ctrl_done    (b_ctrl_done[p]),
        .ctrl_done_id (b_ctrl_done_id[p]),
        .local_done   (b_local_done[p]),
        .local_done_id(b_local_done_id[p]),
        .room         (aw_room[p]),
        .forwarded    (aw_forwarded[p]),
        .issue_seq    (aw_issue_seq[p]),
        .complete_seq (aw_complete_seq[p]),
        .complete_last(b_complete_last[p]),
        .outstanding  (aw_outstanding[p]),
        .idle         (aw_idle[p])
    );
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================
  logic                 ar_bist_eligible;
  logic     [PORTS-1:0] ar_refuse;
  logic     [PORTS-1:0] ar_seq_room;
  logic     [PORTS-1:0] r_local_room;
  logic     [PORTS-1:0] r_local_waiting;
  logic                 r_ctrl_untaken;
  logic                 ar_stage_room;
  ddr_req_t             ddr_ar;
  logic                 ddr_ar_valid;

  for (genvar p = 0; p < PORTS; p++) begin : g_ar_room
    assign ar_seq_room[p] = ar_room[p][ar_head[p].id];
  end

  ow_share_req u_ar (
      .clk            (clk),
      .rst_n          (rst_n),
      .weight         (weight),
      .bist_valid     (stage_ar_valid),
      .bist_id        (stage_ar.id),
      .bist_addr      (stage_ar.addr),
      .bist_allowed   (bist_ar_allowed),
      .bist_room      (1'b1),
      .mission_valid  (ar_valid),
      .mission_head   (ar_head),
      .mission_refuse (ar_refuse),
      .local_room     (r_local_room),
      .seq_room       (ar_seq_room),
      .forward_room   (1'b1),
      .bist_grant     (bist_ar_grant),
      .forward_grant  (ar_forward_grant),
      .local_grant    (ar_local_grant),
      .ddr_valid      (ddr_ar_valid),
      .ddr_ready      (ddr.arready),
      .ddr_req        (ddr_ar),
      .stage_room     (ar_stage_room),
      .bist_request   (ar_bist_eligible)
  );

  assign ar_grant    = ar_forward_grant | ar_local_grant;

  assign ddr.arvalid = ddr_ar_valid && rst_n;
  assign ddr.arid    = ddr_ar.id;
  assign ddr.araddr  = ddr_ar.addr;
  assign ddr.arlen   = ddr_ar.len;
  assign ddr.arsize  = ddr_ar.size;
  assign ddr.arburst = ddr_ar.burst;
  assign ddr.arlock  = ddr_ar.lock;
  assign ddr.arcache = ddr_ar.cache;
  assign ddr.arprot  = ddr_ar.prot;
  assign ddr.arqos   = ddr_ar.qos;
  assign ddr.aruser  = ddr_ar.raw;

  // ==========================================================================
  // Write requests
  // ==========================================================================
  logic                                            aw_bist_eligible;
  logic     [         PORTS-1:0]                   aw_refuse;
  logic     [         PORTS-1:0]                   aw_seq_room;
  logic     [         PORTS-1:0]                   b_local_room;
  logic     [         PORTS-1:0]                   b_local_waiting;
  logic                                            b_ctrl_untaken;
  logic                                            aw_stage_room;
  logic     [         PORTS-1:0][LOCAL_SLOT_W-1:0] b_free_slot;
  ddr_req_t                                        ddr_aw;
  logic                                            ddr_aw_valid;

  logic                                            worder_room;
  logic                                            bist_data_room;
  logic     [WORDER_COUNT_W-1:0]                   worder_count;
  logic     [BIST_W_COUNT_W-1:0]                   bist_data_count;

  for (genvar p = 0; p < PORTS; p++) begin : g_aw_room
    assign aw_seq_room[p] = aw_room[p][aw_head[p].id];
    assign aw_dispose[p]  = '{local_answer: aw_local_grant[p], slot: b_free_slot[p]};
  end

  ow_share_req u_aw (
      .clk            (clk),
      .rst_n          (rst_n),
      .weight         (weight),
      .bist_valid     (stage_aw_valid),
      .bist_id        (stage_aw.req.id),
      .bist_addr      (stage_aw.req.addr),
      .bist_allowed   (bist_aw_allowed),
      .bist_room      (worder_room && bist_data_room),
      .mission_valid  (aw_valid),
      .mission_head   (aw_head),
      .mission_refuse (aw_refuse),
      .local_room     (b_local_room),
      .seq_room       (aw_seq_room),
      .forward_room   (worder_room),
      .bist_grant     (bist_aw_grant),
      .forward_grant  (aw_forward_grant),
      .local_grant    (aw_local_grant),
      .ddr_valid      (ddr_aw_valid),
      .ddr_ready      (ddr.awready),
      .ddr_req        (ddr_aw),
      .stage_room     (aw_stage_room),
      .bist_request   (aw_bist_eligible)
  );

  assign aw_grant    = aw_forward_grant | aw_local_grant;

  assign ddr.awvalid = ddr_aw_valid && rst_n;
  assign ddr.awid    = ddr_aw.id;
  assign ddr.awaddr  = ddr_aw.addr;
  assign ddr.awlen   = ddr_aw.len;
  assign ddr.awsize  = ddr_aw.size;
  assign ddr.awburst = ddr_aw.burst;
  assign ddr.awlock  = ddr_aw.lock;
  assign ddr.awcache = ddr_aw.cache;
  assign ddr.awprot  = ddr_aw.prot;
  assign ddr.awqos   = ddr_aw.qos;
  assign ddr.awuser  = ddr_aw.raw;

  // ==========================================================================
  // Write data
  // ==========================================================================
  worder_tag_t worder_tag;

  logic        ddr_w_valid;
  ddr_w_t      ddr_w;
  logic        worder_head_valid;
  worder_tag_t worder_head_tag;
  logic        worder_withheld;

  always_comb begin
    worder_tag = SRC_BIST;
    if (aw_forward_grant[PORT_TM]) begin
      worder_tag = SRC_TM;
    end else if (aw_forward_grant[PORT_CPU]) begin
      worder_tag = SRC_CPU;
    end
  end



  ow_share_worder u_worder (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (bist_aw_grant || |aw_forward_grant),
      .push_tag   (worder_tag),
      .room       (worder_room),
      .bist_push  (bist_aw_grant),
      .bist_beat  (stage_aw.w),
      .bist_room  (bist_data_room),
      .port_valid (w_valid),
      .port_ready (w_ready),
      .port_beat  (w_beat),
      .ddr_valid  (ddr_w_valid),
      .ddr_ready  (ddr.wready),
      .ddr_beat   (ddr_w),
      .head_valid (worder_head_valid),
      .head_tag   (worder_head_tag),
      .order_count(worder_count),
      .bist_count (bist_data_count)
  );

  // W beats owed next by an initiator that holds them back
  assign worder_withheld = worder_head_valid
      && (((worder_head_tag == SRC_TM) && w_due_withheld[PORT_TM])
      || ((worder_head_tag == SRC_CPU) && w_due_withheld[PORT_CPU]));

  assign ddr.wvalid = ddr_w_valid && rst_n;
  assign ddr.wdata  = ddr_w.data;
  assign ddr.wstrb  = ddr_w.strb;
  assign ddr.wlast  = ddr_w.last;
  assign ddr.wuser  = ddr_w.check;

  // ==========================================================================
  // Responses
  // ==========================================================================
  logic                 r_bist_deliver;
  logic                 r_bist_retire;
  logic [BIST_ID_W-1:0] r_bist_id;
  logic                 b_bist_deliver;
  logic                 b_bist_retire;
  logic [BIST_ID_W-1:0] b_bist_id;
  logic                 r_stray;
  logic                 b_stray;

  ow_share_resp u_resp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ddr_r_valid           (ddr_r_valid),
      .ddr_r_ready           (ddr_r_ready),
      .ddr_r                 (ddr_r),
      .ddr_b_valid           (ddr_b_valid),
      .ddr_b_ready           (ddr_b_ready),
      .ddr_b                 (ddr_b),
      .bist_read_outstanding (bist_read_outstanding),
      .bist_write_outstanding(bist_write_outstanding),
      .bist_flush            (bist_flush),
      .r_bist_deliver        (r_bist_deliver),
      .r_bist_retire         (r_bist_retire),
      .r_bist_id             (r_bist_id),
      .b_bist_deliver        (b_bist_deliver),
      .b_bist_retire         (b_bist_retire),
      .b_bist_id             (b_bist_id),
      .r_stray               (r_stray),
      .b_stray               (b_stray),
      .ar_local_grant        (ar_local_grant),
      .ar_head               (ar_head),
      .ar_issue_seq          (ar_issue_seq),
      .ar_complete_seq       (ar_complete_seq),
      .ar_complete_last      (ar_complete_last),
      .ar_forwarded          (ar_forwarded),
      .aw_local_grant        (aw_local_grant),
      .aw_head               (aw_head),
      .aw_issue_seq          (aw_issue_seq),
      .aw_complete_seq       (aw_complete_seq),
      .b_complete_last       (b_complete_last),
      .aw_forwarded          (aw_forwarded),
      .refuse_resp           (refuse_resp),
      .r_local_room          (r_local_room),
      .b_local_room          (b_local_room),
      .r_local_waiting       (r_local_waiting),
      .b_local_waiting       (b_local_waiting),
      .r_ctrl_untaken        (r_ctrl_untaken),
      .b_ctrl_untaken        (b_ctrl_untaken),
      .b_free_slot           (b_free_slot),
      .local_w_done          (local_w_done),
      .local_w_slot          (local_w_slot),
      .r_valid               (r_valid),
      .r_ready               (r_ready),
      .r_beat                (r_beat),
      .b_valid               (b_valid),
      .b_ready               (b_ready),
      .b_beat                (b_beat),
      .r_ctrl_done           (r_ctrl_done),
      .r_ctrl_done_id        (r_ctrl_done_id),
      .r_local_done          (r_local_done),
      .r_local_done_id       (r_local_done_id),
      .b_ctrl_done           (b_ctrl_done),
      .b_ctrl_done_id        (b_ctrl_done_id),
      .b_local_done          (b_local_done),
      .b_local_done_id       (b_local_done_id)
  );

  // ==========================================================================
  // BIST tracking and responses
  // ==========================================================================
  ow_share_bist u_bist (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_reset       (ctl.soft_reset),
      .ar_grant         (bist_ar_grant),
      .ar_id            (stage_ar.id),
      .aw_grant         (bist_aw_grant),
      .aw_id            (stage_aw.req.id),
      .r_deliver        (r_bist_deliver),
      .r_retire         (r_bist_retire),
      .r_id             (r_bist_id),
      .r_data           (ddr_r.data),
      .r_check          (ddr_r.check),
      .r_resp           (ddr_r.resp),
      .r_last           (ddr_r.last),
      .b_deliver        (b_bist_deliver),
      .b_retire         (b_bist_retire),
      .b_id             (b_bist_id),
      .b_resp           (ddr_b.resp),
      .read_outstanding (bist_read_outstanding),
      .write_outstanding(bist_write_outstanding),
      .flush            (bist_flush),
      .soft_reset_busy  (ctl.soft_reset_busy),
      .r_valid          (bist.r_valid),
      .bist_r_id        (bist.r_id),
      .bist_r_data      (bist.r_data),
      .bist_r_check     (bist.r_check),
      .bist_r_resp      (bist.r_resp),
      .bist_r_last      (bist.r_last),
      .b_valid          (bist.b_valid),
      .bist_b_id        (bist.b_id),
      .bist_b_resp      (bist.b_resp)
  );

  // ==========================================================================
  // Firewall, BIST window check and token bucket
  // ==========================================================================
  localparam int unsigned BUCKET_W = 12;

  logic                                                                    bist_outstanding;
  logic                                                                    drain_busy;
  logic    [   WINDOWS-1:0]                                                held;
  window_t [   WINDOWS-1:0]                                                held_windows;
  logic    [   WINDOWS-1:0]                                                draining;
  logic    [           1:0][PORTS-1:0][MISSION_IDS-1:0][OUTSTANDING_W-1:0] drain_count;
  logic    [   WINDOWS-1:0]                                                release_hold;
  logic    [           1:0]                                                stage_allowed;
  logic                                                                    refill_held;
  logic    [     PORTS-1:0]                                                r_untaken;
  logic    [     PORTS-1:0]                                                b_untaken;
  logic    [  BUCKET_W-1:0]                                                bucket_level;
  logic                                                                    outside_event;
  logic                                                                    violation_event;
  logic    [          31:0]                                                violation_count;
  logic    [AXI_ADDR_W-1:0]                                                violation_addr;

  assign r_untaken = {cpu.rvalid && !cpu.rready, tm.rvalid && !tm.rready};
  assign b_untaken = {cpu.bvalid && !cpu.bready, tm.bvalid && !tm.bready};

  // Lane decoders
  // Each lane decodes its own address with the map here, so the window
  // compare and the grant stay in one timed path inside this unit.
  localparam int unsigned FIREWALL_LANES = 6;

  ow_fwdec_if fwdec ();

  for (genvar lane = 0; lane < FIREWALL_LANES; lane++) begin : g_fwdec
    /* verilator lint_off UNUSEDSIGNAL */
    phys_t lane_phys;
    /* verilator lint_on UNUSEDSIGNAL */

    ow_addr_dec u_dec (
        .map (cfg.map),
        .addr(fwdec.addr[lane]),
        .phys(lane_phys)
    );

    assign fwdec.rank[lane] = lane_phys.rank;
    assign fwdec.row[lane]  = lane_phys.row;
  end

  ow_share_online #(
      .BUCKET_W(BUCKET_W)
  ) u_online (
      .clk                 (clk),
      .rst_n               (rst_n),
      .offline             (offline),
      .windows             (cfg.windows),
      .window_commit       (cfg.window_commit),
      .window_changed      (cfg.window_changed),
      .window_new          (cfg.window_new),
      .share               (cfg.share),
      .run_active          (run.run_active),
      .engine_idle         (run.engine_idle),
      .windows_busy        (run.windows_busy),
      .soft_reset          (ctl.soft_reset),
      .soft_reset_busy     (ctl.soft_reset_busy),
      .stray               (r_stray || b_stray),
      .fwdec               (fwdec),
      .ar_valid            (ar_valid),
      .ar_head             (ar_head),
      .aw_present          (aw_present),
      .aw_valid            (aw_valid),
      .aw_head             (aw_head),
      .ar_seq_room         (ar_seq_room),
      .aw_seq_room         (aw_seq_room),
      .r_local_room        (r_local_room),
      .b_local_room        (b_local_room),
      .r_local_waiting     (r_local_waiting),
      .b_local_waiting     (b_local_waiting),
      .r_untaken           (r_untaken),
      .b_untaken           (b_untaken),
      .r_ctrl_untaken      (r_ctrl_untaken),
      .b_ctrl_untaken      (b_ctrl_untaken),
      .w_withheld          (w_withheld),
      .worder_room         (worder_room),
      .worder_withheld     (worder_withheld),
      .ar_stage_room       (ar_stage_room),
      .aw_stage_room       (aw_stage_room),
      .ar_refuse           (ar_refuse),
      .aw_refuse           (aw_refuse),
      .ar_forward_grant    (ar_forward_grant),
      .ar_local_grant      (ar_local_grant),
      .aw_forward_grant    (aw_forward_grant),
      .aw_local_grant      (aw_local_grant),
      .ar_outstanding      (ar_outstanding),
      .aw_outstanding      (aw_outstanding),
      .r_ctrl_done         (r_ctrl_done),
      .r_ctrl_done_id      (r_ctrl_done_id),
      .b_ctrl_done         (b_ctrl_done),
      .b_ctrl_done_id      (b_ctrl_done_id),
      .bist_ar_valid       (bist.ar_valid),
      .bist_ar_ready       (bist.ar_ready),
      .bist_ar             ('{id: bist.ar_id, addr: bist.ar_addr}),
      .bist_aw_valid       (bist.aw_valid),
      .bist_aw_ready       (bist.aw_ready),
      .bist_aw             ('{id: bist.aw_id, addr: bist.aw_addr}),
      .bist_w_valid        (bist.w_valid),
      .bist_w_ready        (bist.w_ready),
      .bist_w              ('{data: bist.w_data, check: bist.w_check}),
      .stage_ar_valid      (stage_ar_valid),
      .stage_ar            (stage_ar),
      .stage_aw_valid      (stage_aw_valid),
      .stage_aw            (stage_aw),
      .bist_ar_grant       (bist_ar_grant),
      .bist_aw_grant       (bist_aw_grant),
      .ar_bist_eligible    (ar_bist_eligible),
      .bist_ids_outstanding((bist_read_outstanding != '0) || (bist_write_outstanding != '0)),
      .bist_flush          (bist_flush),
      .bist_ar_allowed     (bist_ar_allowed),
      .bist_aw_allowed     (bist_aw_allowed),
      .bist_outstanding    (bist_outstanding),
      .ddr_w_beat          (ddr.wvalid && ddr.wready),
      .ddr_w_held          (ddr.wvalid && !ddr.wready),
      .ddr_r_beat          (ddr.rvalid && ddr.rready),
      .violation_count     (violation_count),
      .violation_addr      (violation_addr),
      .violation_event     (violation_event),
      .outside_event       (outside_event),
      .drain_busy          (drain_busy),
      .held                (held),
      .held_windows        (held_windows),
      .draining            (draining),
      .drain_count         (drain_count),
      .release_hold        (release_hold),
      .stage_allowed       (stage_allowed),
      .refill_held         (refill_held),
      .bucket_level        (bucket_level)
  );

  assign ctl.drain_busy       = drain_busy;
  assign run.drain_busy       = drain_busy;
  assign ctl.windows_closed   = held;
  assign ctl.bist_outstanding = bist_outstanding;
  assign ctl.violation_count  = violation_count;
  assign ctl.ev_violation     = violation_event;
  assign ctl.violation_addr   = violation_addr;
  assign ctl.ev_outside       = outside_event;

  // ==========================================================================
  // Stray count, offline drain and fatal errors
  // ==========================================================================
  logic [31:0] stray_count;
  logic        stray_event;
  logic        mission_drained;

  ow_share_status u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .offline        (offline),
      .ar_idle        (ar_idle),
      .aw_idle        (aw_idle),
      .r_stray        (r_stray),
      .b_stray        (b_stray),
      .outside_event  (outside_event),
      .stray_count    (stray_count),
      .stray_event    (stray_event),
      .mission_drained(mission_drained),
      .fatal          (run.fatal),
      .fatal_code     (run.fatal_code)
  );

  assign ctl.stray_count     = stray_count;
  assign ctl.ev_stray        = stray_event;
  assign run.mission_drained = mission_drained;

endmodule
