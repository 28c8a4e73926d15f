// ============================================================================
// ow_addr_chk.sv : bound checks of the address map
// ============================================================================

module ow_addr_chk
  import ow_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          step_in_valid,
    input logic          step_in_ready,
    input step_t         step_in,
    input logic          step_out_valid,
    input logic          step_out_ready,
    input step_t         step_out,
    input map_t          map,
    input logic          ret_in_valid,
    input read_return_t  ret_in,
    input logic          ret_out_valid,
    input logic          ret_out_ready,
    input read_decoded_t ret_out,
    input logic          addr_idle
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too. The checks stay off until the first reset, because
  // a simulator may start from a random state with reset released.
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // ==========================================================================
  // Step channels
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH      ($bits(step_t)),
      .STALL_BOUND(0)
  ) u_step_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_in_valid),
      .ready(step_in_ready),
      .data (step_in)
  );

  ow_chk_handshake #(
      .WIDTH      ($bits(step_t)),
      .STALL_BOUND(0)
  ) u_step_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_out_valid),
      .ready(step_out_ready),
      .data (step_out)
  );

  // ==========================================================================
  // Decode of the step address
  // ==========================================================================
  // Physical bit i is AXI bit map[i], and a select above the top AXI bit
  // reads as zero. Under a map with distinct selects the encoded address
  // must decode to the step's own address, with every unselected AXI bit
  // zero.
  function automatic phys_t decode(map_t selects, logic [AXI_ADDR_W-1:0] addr);
    logic [PHYS_W-1:0] bits;
    bits = '0;
    for (int i = 0; i < PHYS_W; i++) begin
      if (int'(selects[i]) < AXI_ADDR_W) begin
        bits[i] = addr[selects[i]];
      end
    end
    return phys_t'(bits);
  endfunction

  logic                  map_distinct;
  logic [AXI_ADDR_W-1:0] selected;

  always_comb begin
    map_distinct = 1'b1;
    selected     = '0;
    for (int i = 0; i < PHYS_W; i++) begin
      if (int'(map[i]) < AXI_ADDR_W) begin
        selected[map[i]] = 1'b1;
      end else begin
        map_distinct = 1'b0;
      end
      for (int j = i + 1; j < PHYS_W; j++) begin
        if (map[i] == map[j]) begin
          map_distinct = 1'b0;
        end
      end
    end
  end

  a_step_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_out_valid && map_distinct |->
      decode(
      map, step_out.addr
  ) == step_out.phys && (step_out.addr & ~selected) == '0)
  else $error("step address %h does not decode to its physical address", step_out.addr);

  // ==========================================================================
  // Read return
  // ==========================================================================
  // Each return is decoded under the map of its own cycle and comes out one
  // cycle later with the other fields unchanged.
  logic         ret_in_seen;
  read_return_t ret_in_before;
  map_t         map_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_in_seen <= 1'b0;
    end else begin
      ret_in_seen <= ret_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    ret_in_before <= ret_in;
    map_before    <= map;
  end

  a_ret_decoded :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      ret_in_seen |-> ret_out_valid &&
      ret_out.phys == decode(
      map_before, ret_in_before.addr
  ) && ret_out.element == ret_in_before.element && ret_out.op == ret_in_before.op &&
      ret_out.iteration == ret_in_before.iteration && ret_out.background == ret_in_before.background
      && ret_out.invert == ret_in_before.invert && ret_out.resp == ret_in_before.resp &&
      ret_out.check == ret_in_before.check && ret_out.data == ret_in_before.data)
  else $error("decoded read return lost or changed");

  a_ret_out_taken :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ret_out_valid |-> ret_out_ready)
  else $error("decoded read return stalled");

  // ==========================================================================
  // Idle flag
  // ==========================================================================
  // A step taken at the input is seen by addr_idle from the next cycle until
  // it leaves at the output
  a_idle_after_take :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      step_in_valid && step_in_ready |=> !addr_idle)
  else $error("address map idle with a step just taken");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      addr_idle |-> !step_out_valid)
  else $error("address map idle while presenting a step");

  a_busy_holds_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !addr_idle |-> step_out_valid)
  else $error("address map busy with no step");

endmodule

bind ow_addr ow_addr_chk u_addr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .step_in_valid (step_in.valid),
    .step_in_ready (step_in.ready),
    .step_in       (step_in.step),
    .step_out_valid(step_out.valid),
    .step_out_ready(step_out.ready),
    .step_out      (step_out.step),
    .map           (cfg.map),
    .ret_in_valid  (ret_in.valid),
    .ret_in        (ret_in.ret),
    .ret_out_valid (ret_out.valid),
    .ret_out_ready (ret_out.ready),
    .ret_out       (ret_out.ret),
    .addr_idle     (run.addr_idle)
);
