// ============================================================================
// ow_trn_seq_chk.sv : sequencer ownership, mode and code checks
// ============================================================================

module ow_trn_seq_chk
  import ow_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ops
    input logic ops_valid,
    input logic ops_ready,
    input op_t  ops_op,
    input logic ops_idle,

    // Sweep codes
    input logic  code_valid,
    input logic  code_ready,
    input code_t code,
    input logic  applied_valid,
    input code_t applied_code,

    // Ownership
    input logic                      request,
    input logic [PHYMSTR_TYPE_W-1:0] request_type,
    input logic                      granted,
    input logic                      write_ready,
    input logic                      refused,
    input logic                      reads_pending
);

  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // ==========================================================================
  // Persistency
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH($bits(op_t))
  ) u_ops_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ops_valid),
      .ready(ops_ready),
      .data (ops_op)
  );

  ow_chk_handshake #(
      .WIDTH($bits(code_t))
  ) u_code_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(code_valid),
      .ready(code_ready),
      .data (code)
  );

  // ==========================================================================
  // Ownership
  // ==========================================================================
  logic op_taken;
  logic code_taken;
  logic release_ready;

  assign op_taken      = ops_valid && ops_ready;
  assign code_taken    = code_valid && code_ready;
  assign release_ready = !reads_pending && ops_idle && !ops_valid && !code_valid;

  a_op_granted :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      ops_valid |-> granted && write_ready)
  else $error("op offered while the DFI is not granted");

  a_code_granted :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      code_valid |-> granted && write_ready)
  else $error("sweep code offered while the DFI is not granted");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      request && !refused && granted |=> request || $past(
      release_ready
  ))
  else $error("request dropped before the release conditions held");

  // The controller reads a request that falls in the ack's cycle or the next
  // as a grant not taken, so every grant carries a DRAM command
  logic commanded;

  always_ff @(posedge clk) begin
    if (!rst_n || !granted) begin
      commanded <= 1'b0;
    end else if (op_taken && (ops_op.kind != OP_WAIT)) begin
      commanded <= 1'b1;
    end
  end

  a_command_before_release :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      granted && !request && $past(
      request
  ) |-> commanded)
  else $error("request of a grant dropped with no command");

  a_request_type :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) request && $past(
      request
  ) |-> $stable(
      request_type
  ))
  else $error("request type changed while requesting");

  // ==========================================================================
  // DRAM modes from the op stream
  // ==========================================================================
  logic [RANKS-1:0] leveling;
  logic [RANKS-1:0] mpr;
  logic [      2:0] mr_number;

  assign mr_number = {ops_op.bg[0], ops_op.bank};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leveling <= '0;
      mpr      <= '0;
    end else if (op_taken && (ops_op.kind == OP_MRS)) begin
      if (mr_number == 3'd1) begin
        leveling[ops_op.rank] <= ops_op.address[7];
      end
      if (mr_number == 3'd3) begin
        mpr[ops_op.rank] <= ops_op.address[2];
      end
    end
  end

  a_no_refresh_in_mode :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      op_taken && (ops_op.kind == OP_REF) |-> !leveling[ops_op.rank] && !mpr[ops_op.rank])
  else $error("REF to rank %0d in write-leveling or MPR mode", ops_op.rank);

  // ==========================================================================
  // Codes and reads of a point
  // ==========================================================================
  // A read op counts as in flight from its acceptance until the DFI path
  // holds its tag or the command generator reports idle.

  localparam logic [PHYMSTR_TYPE_W-1:0] TYPE_TRAINING = PHYMSTR_TYPE_W'(3);

  logic  read_owed;
  logic  in_transfer;
  code_t last_code;
  logic  data_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owed <= 1'b0;
    end else if (op_taken && ((ops_op.kind == OP_RD) || (ops_op.kind == OP_MPR_RD))) begin
      read_owed <= 1'b1;
    end else if (reads_pending || ops_idle) begin
      read_owed <= 1'b0;
    end
  end

  // The last sweep code until the PHY takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_transfer <= 1'b0;
    end else if (code_taken) begin
      in_transfer <= 1'b1;
      last_code   <= code;
    end else if (applied_valid && (applied_code == last_code)) begin
      in_transfer <= 1'b0;
    end
  end

  assign data_op = (ops_op.kind == OP_RD) || (ops_op.kind == OP_MPR_RD) ||
      (ops_op.kind == OP_WR) || (ops_op.kind == OP_WL_PULSE);

  // Window probes move only the write DQ delay, which the probe reads do not
  // depend on, so the rule holds for training
  a_code_reads_returned :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      code_taken && (request_type == TYPE_TRAINING) |-> !reads_pending && !read_owed)
  else $error("code written while reads are in flight");

  // A data op is taken at the earliest in the cycle after the one that
  // follows the PHY's transfer of the last code
  a_apply_gap :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      op_taken && data_op |-> !in_transfer && !$past(
      in_transfer
  ) && !code_valid)
  else $error("data op before the PHY took the last sweep code");

endmodule

bind ow_trn_seq ow_trn_seq_chk u_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ops_valid    (ops.valid),
    .ops_ready    (ops.ready),
    .ops_op       (ops.op),
    .ops_idle     (ops.idle),
    .code_valid   (sweep.valid),
    .code_ready   (sweep.ready),
    .code         (sweep.code),
    .applied_valid(applied.valid),
    .applied_code (applied.code),
    .request      (own.request),
    .request_type (own.request_type),
    .granted      (own.granted),
    .write_ready  (own.write_ready),
    .refused      (own.refused),
    .reads_pending(own.reads_pending)
);
