// ============================================================================
// ow_cmp.sv : expected data regeneration and burst compare
// ============================================================================

module ow_cmp
  import ow_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          ow_cfg_if.unit   cfg,
          ow_run_if.cmp    run,
          ow_rdec_if.sink  ret,
          ow_cmp_if.source result
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Everything of a read that waits for its expected word
  typedef struct packed {
    phys_t                  phys;
    logic [PROG_IDX_W-1:0]  element;
    logic [OP_IDX_W-1:0]    op;
    logic [ITER_W-1:0]      iteration;
    logic                   compared;
    logic [1:0]             resp;
    logic [AXI_CHECK_W-1:0] check;
    logic [AXI_DATA_W-1:0]  data;
  } carry_t;

  typedef struct packed {
    phys_t                 phys;
    logic [PROG_IDX_W-1:0] element;
    logic [OP_IDX_W-1:0]   op;
    logic [ITER_W-1:0]     iteration;
    logic [1:0]            resp;
  } read_info_t;

  // ==========================================================================
  // Return intake
  // ==========================================================================
  // The return path never stalls, so ready is tied high and every valid read
  // enters the generator in the cycle it arrives.
  logic   in_valid;
  carry_t in_carry;

  assign ret.ready = 1'b1;
  assign in_valid  = ret.valid;

  always_comb begin
    in_carry.phys      = ret.ret.phys;
    in_carry.element   = ret.ret.element;
    in_carry.op        = ret.ret.op;
    in_carry.iteration = ret.ret.iteration;
    in_carry.compared  = (ret.ret.background != BG_NONE) && (ret.ret.resp == RESP_OKAY);
    in_carry.resp      = ret.ret.resp;
    in_carry.check     = ret.ret.check;
    in_carry.data      = ret.ret.data;
  end

  // ==========================================================================
  // Expected word
  // ==========================================================================
  logic                 expect_valid;
  logic   [BURST_W-1:0] expect_word;
  carry_t               expect_carry;

  ow_datagen #(
      .TAG_W($bits(carry_t))
  ) u_datagen (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .phys      (ret.ret.phys),
      .background(ret.ret.background),
      .invert    (ret.ret.invert),
      .seed      (cfg.seed),
      .bg_word   (cfg.bg_word),
      .in_tag    (in_carry),
      .out_valid (expect_valid),
      .out_data  (expect_word),
      .out_tag   (expect_carry)
  );

  // ==========================================================================
  // Fail bits
  // ==========================================================================
  logic       [BURST_W-1:0] received_word;
  logic                     fail_valid;
  logic       [BURST_W-1:0] fail_bits;
  read_info_t               fail_info;

  for (genvar beat = 0; beat < DDR_BEATS; beat++) begin : g_received
    for (genvar lane = 0; lane < DQ_LANES; lane++) begin : g_lane
      if (lane < DATA_LANES) begin : g_data
        assign received_word[beat*DQ_LANES+lane] = expect_carry.data[beat*DATA_LANES+lane];
      end else begin : g_check
        assign received_word[beat*DQ_LANES+lane] =
            expect_carry.check[beat*(DQ_LANES-DATA_LANES)+lane-DATA_LANES];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid <= 1'b0;
    end else begin
      fail_valid <= expect_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (expect_valid) begin
      fail_bits           <= expect_carry.compared ? (expect_word ^ received_word) : '0;
      fail_info.phys      <= expect_carry.phys;
      fail_info.element   <= expect_carry.element;
      fail_info.op        <= expect_carry.op;
      fail_info.iteration <= expect_carry.iteration;
      fail_info.resp      <= expect_carry.resp;
    end
  end

  // ==========================================================================
  // Masks and lane qualifier
  // ==========================================================================
  // sparse_beat[b] is set when at most two lanes fail in beat b. Each beat is
  // reduced by a tree of saturating counts (0 to 3).
  logic [DDR_BEATS-1:0] beat_mask;
  logic [DDR_BEATS-1:0] sparse_beat;
  logic [ DQ_LANES-1:0] dq_mask;
  logic [ DQ_LANES-1:0] lane_qual;

  for (genvar beat = 0; beat < DDR_BEATS; beat++) begin : g_beat
    logic [DQ_LANES-1:0] beat_bits;
    logic [         1:0] beat_count;

    assign beat_bits       = fail_bits[beat*DQ_LANES+:DQ_LANES];
    assign beat_mask[beat] = |beat_bits;

    ow_cmp_count3 #(
        .WIDTH(DQ_LANES)
    ) u_count (
        .bits (beat_bits),
        .count(beat_count)
    );

    assign sparse_beat[beat] = (beat_count != 2'd3);
  end

  always_comb begin
    dq_mask   = '0;
    lane_qual = '0;
    for (int beat = 0; beat < DDR_BEATS; beat++) begin
      dq_mask |= fail_bits[beat*DQ_LANES+:DQ_LANES];
      lane_qual |= fail_bits[beat*DQ_LANES+:DQ_LANES] & {DQ_LANES{sparse_beat[beat]}};
    end
  end

  // ==========================================================================
  // Result register
  // ==========================================================================
  logic resp_error;

  assign resp_error = (fail_info.resp != RESP_OKAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.valid <= 1'b0;
    end else begin
      result.valid <= fail_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_valid) begin
      result.fail             <= resp_error || (|dq_mask);
      result.result.kind      <= resp_error ? REC_RESP_ERR : REC_DATA_FAIL;
      result.result.resp      <= fail_info.resp;
      result.result.phys      <= fail_info.phys;
      result.result.element   <= fail_info.element;
      result.result.op        <= fail_info.op;
      result.result.iteration <= fail_info.iteration;
      result.result.beat_mask <= beat_mask;
      result.result.dq_mask   <= dq_mask;
      result.result.lane_qual <= lane_qual;
    end
  end

  // ==========================================================================
  // Busy
  // ==========================================================================
  logic [DATAGEN_LATENCY-1:0] generating;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generating <= '0;
    end else begin
      generating <= {generating[DATAGEN_LATENCY-2:0], in_valid};
    end
  end

  assign run.cmp_busy = in_valid || (|generating) || fail_valid || result.valid;

endmodule
