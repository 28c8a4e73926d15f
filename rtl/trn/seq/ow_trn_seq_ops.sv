// ============================================================================
// ow_trn_seq_ops.sv : op and sweep-code emitter of the sequencer
// ============================================================================

module ow_trn_seq_ops
  import ow_trn_pkg::*;
  import ow_trn_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ow_trn_cfg_if.unit cfg,

    // Jobs
    input  logic                           job_valid,
    output logic                           job_ready,
    input  job_t                           job,
    input  logic [BYTES-1:0][  CODE_W-1:0] byte_values,
    input  logic [ BITS-1:0][DESKEW_W-1:0] bit_values,
    input  logic                           halt,
    output logic                           empty,
    output logic                           settled,      // apply time of the last code over

    // Channels
    ow_trn_op_if.source    ops,
    ow_trn_code_if.source  sweep,
    ow_trn_applied_if.monitor applied
);

  localparam int unsigned INDEX_W = BIT_W;
  localparam int unsigned GAP_W = $clog2(CODE_APPLY_CYCLES + 1);
  localparam logic [GAP_W-1:0] GAP_DONE = GAP_W'(CODE_APPLY_CYCLES);
  localparam int unsigned COLUMN_STEP_LOG = 3;

  // ==========================================================================
  // Job register
  // ==========================================================================
  // A job taken while the emitter is idle gives its first item in the same
  // cycle, and a job taken with the last item of the previous one starts in
  // the next cycle, so consecutive jobs leave no gap on the channels.
  logic                            active;
  job_t                            current;
  logic  [  BYTES-1:0][CODE_W-1:0] current_values;
  logic  [INDEX_W-1:0]             index;
  logic  [COUNT_W-1:0]             burst;
  logic                            reading;
  logic                            started;

  logic                            bypass;
  logic                            busy;
  job_t                            source;
  logic  [  BYTES-1:0][CODE_W-1:0] source_values;
  logic  [INDEX_W-1:0]             source_index;
  logic  [COUNT_W-1:0]             source_burst;
  logic                            source_reading;
  logic                            source_started;

  logic                            op_push;
  logic                            op_room;
  op_t                             op_next;
  logic                            code_push;
  logic                            code_room;
  code_t                           code_next;
  logic                            code_out_valid;
  logic                            op_out_valid;
  logic                            last_item;
  logic                            gap_open;
  logic  [  GAP_W-1:0]             gap_count;
  logic                            step_item;
  logic  [INDEX_W-1:0]             index_last;
  logic                            burst_last;
  logic                            finishing;

  assign bypass    = !active && job_valid && !halt;
  assign busy      = (active || bypass) && !halt;
  assign finishing = active && !halt && step_item && last_item;
  assign job_ready = !active || finishing;
  assign empty     = !active && !op_out_valid && !code_out_valid;

  always_comb begin
    if (active) begin
      source         = current;
      source_values  = current_values;
      source_index   = index;
      source_burst   = burst;
      source_reading = reading;
      source_started = started;
    end else begin
      source         = job;
      source_values  = byte_values;
      source_index   = '0;
      source_burst   = '0;
      source_reading = (job.data == DATA_READ);
      source_started = 1'b0;
    end
  end

  // ==========================================================================
  // Apply time
  // ==========================================================================
  // The code channel can hold a code for any time before the PHY takes it.
  // The apply time therefore counts from the transfer of the last sweep code,
  // which is the one that empties the count of sweep codes in the output
  // register because they leave in order.
  logic [1:0] sweep_waiting;
  logic       sweep_pushed;
  logic       sweep_taken;
  logic       transferred;

  assign sweep_pushed = sweep.valid && sweep.ready;
  assign sweep_taken  = applied.valid && applied.source == SOURCE_SWEEP;
  assign transferred  = sweep_taken && (sweep_waiting == 2'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_waiting <= '0;
    end else begin
      sweep_waiting <= sweep_waiting + {1'b0, sweep_pushed} - {1'b0, sweep_taken};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_count <= GAP_DONE;
    end else if (transferred) begin
      gap_count <= '0;
    end else if (gap_count != GAP_DONE) begin
      gap_count <= gap_count + 1'b1;
    end
  end

  assign gap_open = !code_out_valid && (sweep_waiting == '0);
  assign settled  = gap_open && (gap_count == GAP_DONE);

  // ==========================================================================
  // Item of the job
  // ==========================================================================
  logic                pick_mask;
  logic                pick_send;
  logic [  CODE_W-1:0] pick_value;
  logic [DESKEW_W-1:0] pick_deskew;

  always_comb begin
    pick_mask   = 1'b0;
    pick_value  = '0;
    pick_deskew = '0;
    for (int item = 0; item < BITS; item++) begin
      if (source_index == INDEX_W'(item)) begin
        pick_mask   = source.code_mask[item];
        pick_deskew = bit_values[item];
      end
    end
    for (int item = 0; item < BYTES; item++) begin
      if (source_index == INDEX_W'(item)) begin
        pick_value = source_values[item];
      end
    end
  end

  assign index_last = source.per_bit ? INDEX_W'(BITS - 1) : INDEX_W'(BYTES - 1);
  assign burst_last = (source_burst == source.count - 1'b1);

  always_comb begin
    op_push   = 1'b0;
    code_push = 1'b0;
    last_item = 1'b0;
    unique case (source.kind)
      JOB_OP: begin
        op_push   = op_room;
        last_item = 1'b1;
      end
      JOB_DATA: begin
        op_push   = op_room && (source_started || gap_open);
        last_item = burst_last && (source_reading || (source.data != DATA_WRITE_READ));
      end
      default: begin
        code_push = code_room && pick_send;
        last_item = (source_index == index_last);
      end
    endcase
  end

  assign step_item = op_push || code_push || ((source.kind == JOB_CODES) && !pick_send);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= 1'b0;
      index   <= '0;
      burst   <= '0;
      reading <= 1'b0;
      started <= 1'b0;
    end else if (halt) begin
      active <= 1'b0;
    end else if (finishing && job_valid) begin
      active  <= 1'b1;
      index   <= '0;
      burst   <= '0;
      reading <= (job.data == DATA_READ);
      started <= 1'b0;
    end else if (busy) begin
      active  <= !(step_item && last_item);
      index   <= source_index;
      burst   <= source_burst;
      reading <= source_reading;
      started <= source_started;
      if (step_item) begin
        index   <= source_index + 1'b1;
        started <= 1'b1;
        if (burst_last) begin
          burst   <= '0;
          reading <= 1'b1;
        end else begin
          burst <= source_burst + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!active || (finishing && job_valid)) begin
      current        <= job;
      current_values <= byte_values;
    end
  end

  // ==========================================================================
  // Op of the item
  // ==========================================================================
  always_comb begin
    op_next = source.op;
    if (source.kind == JOB_DATA) begin
      op_next           = '0;
      op_next.rank      = source.rank;
      op_next.byte_mask = source.byte_mask;
      op_next.bg        = cfg.train_bg;
      op_next.bank      = cfg.train_bank;
      op_next.address   = source.column + (DFI_ADDR_W'(source_burst) << COLUMN_STEP_LOG);
      op_next.tag.key   = source.key + (PATTERN_KEY_W'(source_burst) << 1);
      op_next.tag.kind  = READ_DATA;
      unique case (source.data)
        DATA_PULSE: op_next.kind = OP_WL_PULSE;
        DATA_WRITE: op_next.kind = OP_WR;
        DATA_READ, DATA_WRITE_READ: begin
          if (!source_reading) begin
            op_next.kind = OP_WR;
          end else if ((source.read_kind == READ_MPR) || (source.read_kind == READ_GATE)) begin
            op_next.kind     = OP_MPR_RD;
            op_next.tag.kind = source.read_kind;
            op_next.bg       = '0;
            op_next.bank     = '0;
            op_next.address  = '0;
          end else begin
            op_next.kind     = OP_RD;
            op_next.tag.kind = source.read_kind;
          end
        end
        default:    op_next.kind = OP_WAIT;
      endcase
    end
  end

  // ==========================================================================
  // Code of the item
  // ==========================================================================
  logic [  CODE_W:0] byte_sum;
  logic [CODE_W-1:0] byte_limit;

  assign byte_limit = code_max(source.code_kind);
  assign byte_sum   = {1'b0, pick_value} + {1'b0, source.offset};

  // A byte whose point falls beyond its field gets no transfer
  assign pick_send  = pick_mask && (source.per_bit || (byte_sum <= {1'b0, byte_limit}));

  always_comb begin
    code_next.rank  = source.rank;
    code_next.kind  = source.code_kind;
    code_next.index = CODE_INDEX_W'(source_index);
    code_next.value = source.per_bit ? CODE_W'(pick_deskew) : byte_sum[CODE_W-1:0];
  end

  // ==========================================================================
  // Output buffers
  // ==========================================================================
  logic op_in_ready;
  logic code_in_ready;

  assign op_room   = op_in_ready;
  assign code_room = code_in_ready;

  ow_eb #(
      .WIDTH($bits(op_t))
  ) u_op_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (busy && op_push),
      .in_ready (op_in_ready),
      .in_data  (op_next),
      .out_valid(op_out_valid),
      .out_ready(ops.ready),
      .out_data (ops.op)
  );

  ow_eb #(
      .WIDTH($bits(code_t))
  ) u_code_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (busy && code_push),
      .in_ready (code_in_ready),
      .in_data  (code_next),
      .out_valid(code_out_valid),
      .out_ready(sweep.ready),
      .out_data (sweep.code)
  );

  assign ops.valid   = op_out_valid;
  assign sweep.valid = code_out_valid;

endmodule
