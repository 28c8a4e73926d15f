// ============================================================================
// ow_share_chk_firewall.sv : window firewall, hold and bucket model checks
// ============================================================================

module ow_share_chk_firewall
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned LANES    = 6,
    parameter int unsigned BUCKET_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Configuration and run control
    input logic                  offline,
    input window_t [WINDOWS-1:0] windows,
    input logic                  commit,
    input logic    [WINDOWS-1:0] changed,
    input logic    [WINDOWS-1:0] added,
    input logic    [SHARE_W-1:0] share,
    input logic                  engine_idle,
    input logic    [WINDOWS-1:0] windows_busy,
    input logic                  soft_reset,
    input logic                  soft_reset_busy,

    // Status outputs and window state
    input logic                  bist_outstanding,
    input logic    [WINDOWS-1:0] windows_closed,
    input logic                  drain_busy,
    input logic    [WINDOWS-1:0] draining,
    input window_t [WINDOWS-1:0] held_windows,

    // Decode lanes
    input logic [LANES-1:0][RANK_W-1:0] lane_rank,
    input logic [LANES-1:0][ ROW_W-1:0] lane_row,

    // Grants
    input logic [     PORTS-1:0] ar_forward_grant,
    input logic [     PORTS-1:0] aw_forward_grant,
    input logic                  bist_ar_grant,
    input logic                  bist_aw_grant,
    input logic [AXI_ADDR_W-1:0] ar_grant_addr,
    input logic [AXI_ADDR_W-1:0] aw_grant_addr,

    // BIST requests at the stage input
    input logic bist_ar_valid,
    input logic bist_ar_ready,
    input logic bist_aw_valid,
    input logic bist_aw_ready,

    // Controller
    input logic                  ddr_arvalid,
    input logic                  ddr_arready,
    input logic [     SRC_W-1:0] ddr_arsrc,
    input logic [AXI_ADDR_W-1:0] ddr_araddr,
    input logic                  ddr_awvalid,
    input logic                  ddr_awready,
    input logic [     SRC_W-1:0] ddr_awsrc,
    input logic [AXI_ADDR_W-1:0] ddr_awaddr,
    input logic                  ddr_w_beat,
    input logic                  ddr_r_beat,

    // Token bucket
    input logic                refill_held,
    input logic [BUCKET_W-1:0] bucket_level
);

  // Reset taken at the last edge, checks off until the first reset
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  localparam int unsigned LANE_BIST_AR = 4;
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned MODEL_W = BUCKET_W + 4;
  localparam logic signed [MODEL_W-1:0] TOKEN = MODEL_W'(256);
  localparam logic signed [MODEL_W-1:0] TOKENS_MAX = MODEL_W'(2048);

  // ==========================================================================
  // Held slots and draining marks
  // ==========================================================================
  // Kept from the commit pulse and the interface rules, not from the unit
  logic    [WINDOWS-1:0] model_held;
  window_t [WINDOWS-1:0] model_held_windows;
  logic    [WINDOWS-1:0] model_added;
  logic    [WINDOWS-1:0] model_draining;
  logic                  drain_started;

  for (genvar w = 0; w < WINDOWS; w++) begin : g_held
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        model_held[w]         <= 1'b0;
        model_held_windows[w] <= '0;
      end else if (commit && changed[w]) begin
        model_held[w]         <= 1'b1;
        model_held_windows[w] <= windows[w];
      end else if ((!windows_busy[w] && !soft_reset && !soft_reset_busy)
                   || (!bist_outstanding && engine_idle)) begin
        model_held[w] <= 1'b0;
      end
    end

    a_held_window :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        model_held[w] |-> held_windows[w] == model_held_windows[w])
    else $error("held slot %0d does not hold the old window", w);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_added   <= '0;
      drain_started <= 1'b0;
    end else begin
      drain_started <= commit && (added != '0);
      if (commit) begin
        model_added <= added;
      end
    end
  end

  assign model_draining = drain_busy ? model_added : '0;

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      windows_closed == model_held)
  else $error("held mask %b, expected %b", windows_closed, model_held);

  a_drain_start :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      drain_started |-> drain_busy)
  else $error("no drain on the edge of a set with a new window");

  a_draining :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      draining == model_draining)
  else $error("draining marks %b, expected %b", draining, model_draining);

  a_presented :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_ar_valid || bist_aw_valid |-> bist_outstanding)
  else $error("BIST request presented with no BIST outstanding");

  // ==========================================================================
  // Lane verdicts
  // ==========================================================================
  function automatic logic in_bist_set(input logic [RANK_W-1:0] rank, input logic [ROW_W-1:0] row);
    logic in_set;

    in_set = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (windows[w].valid && !model_draining[w] && (rank == windows[w].rank)
          && (row >= windows[w].row_first) && (row <= windows[w].row_last)) begin
        in_set = 1'b1;
      end
      if (model_held[w] && (rank == model_held_windows[w].rank)
          && (row >= model_held_windows[w].row_first)
          && (row <= model_held_windows[w].row_last)) begin
        in_set = 1'b1;
      end
    end
    return in_set;
  endfunction

  logic [LANES-1:0] lane_closed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_closed[lane] = 1'b0;
      for (int w = 0; w < WINDOWS; w++) begin
        if (windows[w].valid && (lane_rank[lane] == windows[w].rank)
            && (lane_row[lane] >= windows[w].row_first)
            && (lane_row[lane] <= windows[w].row_last)) begin
          lane_closed[lane] = 1'b1;
        end
        if (model_held[w] && (lane_rank[lane] == model_held_windows[w].rank)
            && (lane_row[lane] >= model_held_windows[w].row_first)
            && (lane_row[lane] <= model_held_windows[w].row_last)) begin
          lane_closed[lane] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // BIST request stage
  // ==========================================================================
  // Rank and row of each request taken into the stage, from its lane in the
  // cycle it is taken. A grant takes the oldest, which must lie in the BIST
  // set of the grant cycle. The soft reset empties the stage.
  for (genvar c = 0; c < 2; c++) begin : g_bist_stage
    logic                                         load;
    logic                                         grant;
    logic [          STAGE_DEPTH-1:0][RANK_W-1:0] entry_rank;
    logic [          STAGE_DEPTH-1:0][ ROW_W-1:0] entry_row;
    logic [$clog2(STAGE_DEPTH+1)-1:0]             count;

    if (c == 0) begin : g_read
      assign load  = bist_ar_valid && bist_ar_ready;
      assign grant = bist_ar_grant;
    end else begin : g_write
      assign load  = bist_aw_valid && bist_aw_ready;
      assign grant = bist_aw_grant;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || soft_reset) begin
        count <= '0;
      end else begin
        count <= count + ($clog2(STAGE_DEPTH + 1))'(load) - ($clog2(STAGE_DEPTH + 1))'(grant);
      end
      if (grant) begin
        entry_rank[0] <= entry_rank[1];
        entry_row[0]  <= entry_row[1];
      end
      if (load) begin
        entry_rank[32'(count)-32'(grant)] <= lane_rank[LANE_BIST_AR+c];
        entry_row[32'(count)-32'(grant)]  <= lane_row[LANE_BIST_AR+c];
      end
    end

    a_stage_bound :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        32'(count) <= STAGE_DEPTH)
    else $error("BIST stage %0d holds %0d requests", c, count);

    a_no_load_in_soft_reset :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        soft_reset |-> !load)
    else $error("BIST stage %0d took a request in the soft reset cycle", c);

    a_grant_from_stage :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        grant |-> count != '0)
    else $error("BIST channel %0d granted with its stage empty", c);

    a_bist_in_set :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        !offline && grant |-> in_bist_set(
        entry_rank[0], entry_row[0]
    ))
    else $error("BIST channel %0d granted outside the modelled BIST set", c);

    a_presented :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        (count != '0) |-> bist_outstanding)
    else $error("BIST request in stage %0d with no BIST presented", c);
  end

  // ==========================================================================
  // Controller stage
  // ==========================================================================
  // Each grant into a controller stage records its address and the verdict
  // of its grant cycle, and the request leaving for the controller must match
  // the oldest record.
  for (genvar c = 0; c < 2; c++) begin : g_stage
    logic                                           grant;
    logic                                           bad;
    logic [         AXI_ADDR_W-1:0]                 grant_addr;
    logic                                           take;
    logic                                           mission;
    logic [         AXI_ADDR_W-1:0]                 ddr_addr;
    logic [        QUEUE_DEPTH-1:0][AXI_ADDR_W-1:0] record_addr;
    logic [        QUEUE_DEPTH-1:0]                 record_bad;
    logic [$clog2(QUEUE_DEPTH)-1:0]                 head;
    logic [$clog2(QUEUE_DEPTH)-1:0]                 tail;
    logic [  $clog2(QUEUE_DEPTH):0]                 count;

    if (c == 0) begin : g_read
      assign grant = bist_ar_grant || (ar_forward_grant != '0);
      assign bad = ((ar_forward_grant[PORT_TM] && lane_closed[2*PORT_TM])
          || (ar_forward_grant[PORT_CPU] && lane_closed[2*PORT_CPU])
          || (offline && (ar_forward_grant != '0)));
      assign grant_addr = ar_grant_addr;
      assign take = ddr_arvalid && ddr_arready;
      assign mission = ddr_arsrc != SRC_BIST;
      assign ddr_addr = ddr_araddr;
    end else begin : g_write
      assign grant = bist_aw_grant || (aw_forward_grant != '0);
      assign bad = ((aw_forward_grant[PORT_TM] && lane_closed[2*PORT_TM+1])
          || (aw_forward_grant[PORT_CPU] && lane_closed[2*PORT_CPU+1])
          || (offline && (aw_forward_grant != '0)));
      assign grant_addr = aw_grant_addr;
      assign take = ddr_awvalid && ddr_awready;
      assign mission = ddr_awsrc != SRC_BIST;
      assign ddr_addr = ddr_awaddr;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head  <= '0;
        tail  <= '0;
        count <= '0;
      end else begin
        if (grant) begin
          record_addr[tail] <= grant_addr;
          record_bad[tail]  <= bad;
          tail              <= tail + 1'b1;
        end
        if (take && (count != '0)) begin
          head <= head + 1'b1;
        end
        count <= count + ($clog2(
            QUEUE_DEPTH
        ) + 1)'(grant) - ($clog2(
            QUEUE_DEPTH
        ) + 1)'(take && (count != '0));
      end
    end

    a_stage_depth :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        32'(count) <= STAGE_DEPTH)
    else $error("channel %0d controller stage above two requests", c);

    a_controller_granted :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        take |-> (count != '0) && (ddr_addr == record_addr[head]))
    else $error("channel %0d request at the controller is not the granted one", c);

    a_controller_open :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        take && (count != '0) && mission |-> !record_bad[head])
    else
      $error(
          "channel %0d mission fragment 0x%0h reached the controller into a closed window",
          c,
          ddr_addr
      );
  end

  // ==========================================================================
  // Token bucket
  // ==========================================================================
  // Signed and wide, so a level below zero or above eight tokens shows
  logic signed [MODEL_W-1:0] model_level;
  logic signed [MODEL_W-1:0] model_gain;
  logic signed [MODEL_W-1:0] model_spend;
  logic signed [MODEL_W-1:0] model_next;

  always_comb begin
    model_gain = MODEL_W'(share) * (MODEL_W'(ddr_w_beat) + MODEL_W'(ddr_r_beat));
    if (!ddr_w_beat && !ddr_r_beat && !refill_held) begin
      model_gain = TOKEN;
    end
    model_spend = offline ? '0 : ((bist_ar_grant ? TOKEN : '0) + (bist_aw_grant ? TOKEN : '0));
    model_next  = model_level + model_gain - model_spend;
    if (model_next > TOKENS_MAX) begin
      model_next = TOKENS_MAX;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      model_level <= '0;
    end else begin
      model_level <= model_next;
    end
  end

  a_bucket_model :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      MODEL_W'(bucket_level) == model_level)
  else $error("bucket level 0x%0h, model 0x%0h", bucket_level, model_level);

  a_bucket_floor :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) model_level >= 0)
  else $error("bucket level below zero");

endmodule

bind ow_share ow_share_chk_firewall u_share_chk_firewall (
    .clk             (clk),
    .rst_n           (rst_n),
    .offline         (offline),
    .windows         (cfg.windows),
    .commit          (cfg.window_commit),
    .changed         (cfg.window_changed),
    .added           (cfg.window_new),
    .share           (cfg.share),
    .engine_idle     (run.engine_idle),
    .windows_busy    (run.windows_busy),
    .soft_reset      (ctl.soft_reset),
    .soft_reset_busy (ctl.soft_reset_busy),
    .bist_outstanding(bist_outstanding),
    .windows_closed  (held),
    .drain_busy      (drain_busy),
    .draining        (draining),
    .held_windows    (held_windows),
    .lane_rank       (fwdec.rank),
    .lane_row        (fwdec.row),
    .ar_forward_grant(ar_forward_grant),
    .aw_forward_grant(aw_forward_grant),
    .bist_ar_grant   (bist_ar_grant),
    .bist_aw_grant   (bist_aw_grant),
    .ar_grant_addr   (u_ar.grant_req.addr),
    .aw_grant_addr   (u_aw.grant_req.addr),
    .bist_ar_valid   (bist.ar_valid),
    .bist_ar_ready   (bist.ar_ready),
    .bist_aw_valid   (bist.aw_valid),
    .bist_aw_ready   (bist.aw_ready),
    .ddr_arvalid     (ddr.arvalid),
    .ddr_arready     (ddr.arready),
    .ddr_arsrc       (ddr.arid[ow_pkg::DDR_ID_W-1-:ow_pkg::SRC_W]),
    .ddr_araddr      (ddr.araddr),
    .ddr_awvalid     (ddr.awvalid),
    .ddr_awready     (ddr.awready),
    .ddr_awsrc       (ddr.awid[ow_pkg::DDR_ID_W-1-:ow_pkg::SRC_W]),
    .ddr_awaddr      (ddr.awaddr),
    .ddr_w_beat      (ddr.wvalid && ddr.wready),
    .ddr_r_beat      (ddr.rvalid && ddr.rready),
    .refill_held     (refill_held),
    .bucket_level    (bucket_level)
);
