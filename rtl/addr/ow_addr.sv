// ============================================================================
// ow_addr.sv : run-time address map, encoder and decoder
// ============================================================================

module ow_addr
  import ow_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          ow_cfg_if.unit    cfg,
          ow_step_if.sink   step_in,
          ow_step_if.source step_out,
          ow_rret_if.sink   ret_in,
          ow_rdec_if.source ret_out,
          ow_run_if.addr    run
);

  localparam int unsigned STEP_W = $bits(step_t);

  // ==========================================================================
  // Step encoder
  // ==========================================================================
  logic  [AXI_ADDR_W-1:0] step_addr;
  step_t                  step_mapped;

  ow_addr_enc u_step_enc (
      .map (cfg.map),
      .phys(step_in.step.phys),
      .addr(step_addr)
  );

  always_comb begin
    step_mapped      = step_in.step;
    step_mapped.addr = step_addr;
  end

  ow_eb #(
      .WIDTH(STEP_W)
  ) u_step_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step_in.valid),
      .in_ready (step_in.ready),
      .in_data  (step_mapped),
      .out_valid(step_out.valid),
      .out_ready(step_out.ready),
      .out_data (step_out.step)
  );

  // The skid slot only fills behind a full main slot, so the output valid
  // covers both
  assign run.addr_idle = !step_out.valid;

  // ==========================================================================
  // Read return decoder
  // ==========================================================================
  // The return path never stalls, so ret_out.ready is not looked at. A bound
  // checker asserts that compare keeps it high.
  phys_t         ret_phys;
  logic          ret_valid;
  read_decoded_t ret_decoded;

  ow_addr_dec u_ret_dec (
      .map (cfg.map),
      .addr(ret_in.ret.addr),
      .phys(ret_phys)
  );

  assign ret_in.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
    end else begin
      ret_valid <= ret_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_in.valid) begin
      ret_decoded.phys       <= ret_phys;
      ret_decoded.element    <= ret_in.ret.element;
      ret_decoded.op         <= ret_in.ret.op;
      ret_decoded.iteration  <= ret_in.ret.iteration;
      ret_decoded.background <= ret_in.ret.background;
      ret_decoded.invert     <= ret_in.ret.invert;
      ret_decoded.resp       <= ret_in.ret.resp;
      ret_decoded.check      <= ret_in.ret.check;
      ret_decoded.data       <= ret_in.ret.data;
    end
  end

  assign ret_out.valid = ret_valid;
  assign ret_out.ret   = ret_decoded;

endmodule
