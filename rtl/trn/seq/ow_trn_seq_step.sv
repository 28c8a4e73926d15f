// ============================================================================
// ow_trn_seq_step.sv : training steps of every rank of a run
// ============================================================================

module ow_trn_seq_step
  import ow_trn_pkg::*;
  import ow_trn_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ow_trn_cfg_if.unit cfg,

    // Commands from the run control
    input  logic                  cmd_valid,
    input  command_e              cmd,
    output logic                  cmd_done,
    input  logic     [RANK_W-1:0] rank,
    input  step_e                 step,
    input  logic                  read_vref_on,       // RD_VREF enabled in the run
    input  logic                  write_vref_on,
    input  logic                  abort,
    output logic                  failed,             // pulse, a fail bit was recorded
    input  logic                  record_clear,
    input  logic     [ RANKS-1:0] record_clear_ranks,

    // Sweep engine
    output logic                                     svc_valid,
    input  logic                                     svc_ready,
    output service_e                                 svc_kind,
    output dram_mode_e                               svc_mode,
    output logic                                     svc_partial,
    output job_t                                     svc_job,
    output point_kind_e                              svc_point_kind,
    output logic        [      GATE_W:0]             svc_points,
    output code_kind_e                               svc_code_kind,
    output logic        [STEP_LOG_W-1:0]             svc_step_log,
    output logic        [     BYTES-1:0]             svc_byte_skip,
    output logic        [      VREF_W:0]             svc_vref,
    output logic        [     BYTES-1:0][CODE_W-1:0] byte_values,

    // Eye settings and results
    input logic             sweep_begin,
    input logic             sweep_end,
          ow_trn_eye_if.seq eye,

    // Result scan and shadow
    output logic                               scan_clear,
    output logic                               scan_run,
    output logic       [BIT_W-1:0]             scan_bit,
    output logic                               min_apply,
    output logic                               write_eye,
    output logic       [ BITS-1:0]             bit_skip,
    output logic       [BYTES-1:0]             byte_skip,
    input  logic       [ BITS-1:0]             bit_fail,
    input  logic       [ BITS-1:0]             active_bits,
    input  logic       [BYTES-1:0]             byte_pass,
    input  logic       [BYTES-1:0]             byte_fail,
    output logic                               step_first,
    output code_kind_e                         step_kind,
    input  logic                               shadow_busy,
    input  logic       [BYTES-1:0][CODE_W-1:0] shadow_now,
    input  logic       [BYTES-1:0][CODE_W-1:0] shadow_delay,
    input  logic       [BYTES-1:0]             entry_byte_skip,
    input  logic       [ BITS-1:0]             entry_bits,
    input  logic       [ GATE_W:0]             cycle_points,
    output logic       [      1:0]             bits_mode,
    output logic       [BYTES-1:0]             step_fail_bytes,

    // Records and trained halves
           ow_trn_record_if.source                          record,
    output logic                   [BYTES-1:0][WIDTH_W-1:0] trained_half
);

  localparam logic [CODE_W-1:0] WR_DQ_DEFAULT = CODE_W'(TAPS_PER_UI / 2);
  localparam int unsigned WL_SWEEP_W = 8;
  localparam int unsigned STAGE_W = 4;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SVC,
    ST_SVC_WAIT,
    ST_PHASE,
    ST_MODE,
    ST_RESULT,
    ST_BITS,
    ST_VREF_RESULT,
    ST_DONE
  } state_e;


  state_e                    state;
  state_e                    resume;
  state_e                    mode_resume;
  proc_e                     proc;
  logic        [STAGE_W-1:0] phase;
  dram_mode_e                dram_mode;
  dram_mode_e                mode_target;
  logic        [  BYTES-1:0] coarse_dead;
  logic        [   VREF_W:0] vref_current;
  logic        [        5:0] vref_count;
  logic                      final_eye;

  // ==========================================================================
  // Per-step settings
  // ==========================================================================
  logic                      edge_gate;
  sweep_mode_e               edge_mode;
  point_kind_e               edge_point;

  assign edge_gate  = (proc == PROC_GATE);
  assign edge_mode  = edge_gate ? SWEEP_GATE_EDGE : SWEEP_WL_EDGE;
  assign edge_point = edge_gate ? POINT_GATE_READ : POINT_PULSE;
  code_kind_e proc_kind;
  logic       proc_write;

  assign proc_kind = proc_code_kind(proc);
  assign proc_write = (proc == PROC_WRITE_EYE) || (proc == PROC_WRITE_VREF) || (proc == PROC_CYCLE);



  // ==========================================================================
  // Outputs to the eye and the emitter
  // ==========================================================================
  assign eye.sweep_begin = sweep_begin;
  assign eye.sweep_end = sweep_end;
  assign eye.bursts = cfg.bursts;
  assign eye.vote_limit = cfg.vote_limit;
  assign eye.bit_skip = bit_skip;
  assign eye.byte_skip = svc_byte_skip;
  assign eye.base = byte_values;
  assign eye.step_log = svc_step_log;

  assign scan_run = (state == ST_BITS);
  assign scan_clear = (state == ST_RESULT);
  assign write_eye = proc_write;
  // The final eye of a Vref step keeps the values loaded when the step began
  assign step_first = (state == ST_PHASE) && (phase == '0) && !final_eye;
  assign step_kind = proc_kind;
  assign record.clear = record_clear;
  assign record.clear_ranks = record_clear_ranks;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Service request helpers
  task automatic call(input service_e kind, input state_e back);
    svc_kind <= kind;
    resume   <= back;
    state    <= ST_SVC;
  endtask

  task automatic code_job(input code_kind_e kind, input logic per_bit, input logic [BITS-1:0] mask);
    svc_job           <= '0;
    svc_job.kind      <= JOB_CODES;
    svc_job.rank      <= rank;
    svc_job.code_kind <= kind;
    svc_job.per_bit   <= per_bit;
    svc_job.code_mask <= mask;
    call(SVC_JOB, ST_PHASE);
  endtask


  task automatic sweep(input sweep_mode_e mode, input point_kind_e point_kind,
                       input logic [GATE_W:0] points, input logic [STEP_LOG_W-1:0] step_log,
                       input logic [BYTES-1:0] skip);
    eye.mode       <= mode;
    svc_point_kind <= point_kind;
    svc_points     <= points;
    svc_code_kind  <= swept_kind(mode);
    svc_step_log   <= step_log;
    svc_byte_skip  <= skip;
    call(SVC_SWEEP, ST_PHASE);
  endtask

  task automatic all_values(input logic [CODE_W-1:0] value);
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      byte_values[byte_index] <= value;
    end
  endtask

  task automatic fail_record(input logic [BITS-1:0] bits, input logic [BYTES-1:0] bytes);
    record.fail_valid <= (bits != '0) || (bytes != '0);
    record.fail_bits  <= bits;
    record.fail_bytes <= bytes;
    failed            <= (bits != '0) || (bytes != '0);
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= ST_IDLE;
      resume            <= ST_IDLE;
      proc              <= PROC_WL;
      phase             <= '0;
      dram_mode         <= MODE_NORMAL;
      mode_target       <= MODE_NORMAL;
      min_apply         <= 1'b0;
      bit_skip          <= '0;
      byte_skip         <= '0;
      vref_current      <= '0;
      vref_count        <= '0;
      bits_mode         <= BITS_ZERO;
      step_fail_bytes   <= '0;
      final_eye         <= 1'b0;
      scan_bit          <= '0;
      mode_resume       <= ST_IDLE;
      cmd_done          <= 1'b0;
      failed            <= 1'b0;
      svc_valid         <= 1'b0;
      eye.vref_begin    <= 1'b0;
      eye.vref_point    <= 1'b0;
      eye.vref_end      <= 1'b0;
      record.fail_valid <= 1'b0;
    end else begin
      cmd_done          <= 1'b0;
      failed            <= 1'b0;
      eye.vref_begin    <= 1'b0;
      eye.vref_point    <= 1'b0;
      eye.vref_end      <= 1'b0;
      record.fail_valid <= 1'b0;
      record.fail_rank  <= rank;
      record.fail_step  <= step;

      unique case (state)
        ST_IDLE: begin
          if (cmd_valid) begin
            unique case (cmd)
              CMD_RANK: begin
                bit_skip  <= '0;
                byte_skip <= '0;
                for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
                  trained_half[byte_index] <= cfg.write_min_width >> 1;
                end
                state <= ST_DONE;
              end
              CMD_PROC: begin
                proc      <= proc_e'(step);
                phase     <= '0;
                min_apply <= 1'b0;
                final_eye <= 1'b0;
                state     <= ST_PHASE;
              end
              CMD_NORMAL: begin
                mode_target <= MODE_NORMAL;
                mode_resume <= ST_DONE;
                state       <= ST_MODE;
              end
              CMD_PAY: begin
                call(SVC_PAY_DEBT, ST_DONE);
              end
              default: begin
                call(SVC_CLOSE, ST_DONE);
              end
            endcase
          end
        end

        ST_DONE: begin
          cmd_done <= 1'b1;
          state    <= ST_IDLE;
        end

        // Service call and return
        ST_SVC: begin
          svc_valid <= 1'b1;
          if (svc_valid && svc_ready) begin
            svc_valid <= 1'b0;
            state     <= ST_SVC_WAIT;
          end
        end

        ST_SVC_WAIT: begin
          if (svc_ready) begin
            state <= resume;
          end
        end

        // DRAM mode changes
        ST_MODE: begin
          svc_mode    <= dram_mode;
          svc_partial <= 1'b0;
          svc_vref    <= {cfg.write_vref_range, cfg.mode_register[6][VREF_W-1:0]};
          if (dram_mode == mode_target) begin
            state <= mode_resume;
          end else if ((dram_mode == MODE_MPR_GATE) && (mode_target == MODE_MPR)) begin
            svc_partial <= 1'b1;
            dram_mode   <= MODE_MPR;
            call(SVC_EXIT, ST_MODE);
          end else if (dram_mode != MODE_NORMAL) begin
            svc_vref  <= cfg.mode_register[6][VREF_W:0];
            dram_mode <= MODE_NORMAL;
            call(SVC_EXIT, ST_MODE);
          end else if (abort) begin
            state <= mode_resume;
          end else begin
            svc_mode  <= mode_target;
            dram_mode <= mode_target;
            call(SVC_ENTER, ST_MODE);
          end
        end

        // Results
        ST_RESULT: begin
          if (abort) begin
            state <= ST_DONE;
          end else if (eye.result_valid) begin
            phase <= phase + 1'b1;
            state <= ST_PHASE;
          end
        end

        ST_VREF_RESULT: begin
          if (eye.vref_valid) begin
            phase <= phase + 1'b1;
            state <= ST_PHASE;
          end
        end

        ST_BITS: begin
          scan_bit <= scan_bit + 1'b1;
          if (scan_bit == BIT_W'(BITS - 1)) begin
            scan_bit <= '0;
            phase <= phase + 1'b1;
            state <= ST_PHASE;
          end
        end

        // Step procedures, each phase after the shadow's load
        default: begin
          if (abort) begin
            state <= ST_DONE;
          end else if (shadow_busy) begin
            state <= ST_PHASE;
          end else if (phase == '0) begin
            // Every step first puts the rank in its DRAM mode
            phase       <= phase + 1'b1;
            mode_target <= proc_mode(proc);
            mode_resume <= ST_PHASE;
            state       <= ST_MODE;
            if (proc == PROC_READ_EYE) begin
              min_apply <= min_apply || !read_vref_on;
            end else if (proc == PROC_WRITE_EYE) begin
              min_apply <= min_apply || !write_vref_on;
            end
          end else begin
            unique case (proc)

              // Write leveling and gate, coarse then fine
              PROC_WL, PROC_GATE: begin
                unique case (phase)
                  4'd1: begin
                    all_values('0);
                    phase <= phase + 1'b1;
                    sweep(edge_mode, edge_point, edge_gate ? sweep_points(
                          GATE_W, cfg.coarse_step_log) : sweep_points(
                          WL_SWEEP_W, cfg.coarse_step_log), cfg.coarse_step_log, byte_skip);
                  end
                  4'd3: begin
                    coarse_dead <= ~eye.byte_found & ~byte_skip;
                    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
                      byte_values[byte_index] <= fine_base(
                          eye.byte_code[byte_index],
                          edge_gate ? GATE_MIDDLE : '0,
                          cfg.coarse_step_log
                      );
                    end
                    phase <= phase + 1'b1;
                    sweep(edge_mode, edge_point, fine_points(cfg.coarse_step_log), '0,
                          byte_skip | ~eye.byte_found);
                  end
                  4'd2, 4'd4: begin
                    state <= ST_RESULT;
                  end
                  4'd5: begin
                    fail_bytes_to_values(coarse_dead | (~eye.byte_found & ~byte_skip));
                    phase <= phase + 1'b1;
                    code_job(proc_kind, 1'b0, BITS'(~byte_skip));
                  end
                  default: begin
                    state <= ST_DONE;
                  end
                endcase
              end

              // Read and write eyes, also the final eyes of the Vref steps
              PROC_READ_EYE, PROC_WRITE_EYE: begin
                unique case (phase)
                  4'd1: begin
                    bits_mode <= BITS_ZERO;
                    phase     <= phase + 1'b1;
                    code_job((proc == PROC_READ_EYE) ? CODE_RD_DESKEW : CODE_WR_DESKEW, 1'b1,
                             active_bits);
                  end
                  4'd2: begin
                    all_values('0);
                    phase <= phase + 1'b1;
                    sweep((proc == PROC_READ_EYE) ? SWEEP_READ_EYE : SWEEP_WRITE_EYE,
                          (proc == PROC_READ_EYE) ? POINT_MPR_READ : POINT_WRITE_READ, sweep_points(
                          DELAY_W, cfg.eye_step_log), cfg.eye_step_log, byte_skip);
                  end
                  4'd3: begin
                    state <= ST_RESULT;
                  end
                  4'd4: begin
                    scan_bit <= '0;
                    state    <= ST_BITS;
                  end
                  4'd5: begin
                    phase <= phase + 1'b1;
                  end
                  4'd6: begin
                    bits_mode <= BITS_RESULT;
                    phase     <= phase + 1'b1;
                    code_job((proc == PROC_READ_EYE) ? CODE_RD_DESKEW : CODE_WR_DESKEW, 1'b1,
                             active_bits);
                  end
                  4'd7: begin
                    fail_record(bit_fail, byte_fail);
                    bit_skip  <= bit_skip | bit_fail;
                    byte_skip <= byte_skip | byte_fail;
                    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
                      byte_values[byte_index] <= byte_pass[byte_index] ?
                          eye.byte_code[byte_index] : shadow_delay[byte_index];
                    end
                    step_fail_bytes <= byte_fail;
                    if (proc == PROC_WRITE_EYE) begin
                      trained_half <= eye.byte_half;
                    end
                    phase <= phase + 1'b1;
                    code_job(proc_kind, 1'b0, BITS'(~byte_skip));
                  end

                  // A byte failing the final read eye also gets back its Vref
                  4'd8: begin
                    phase <= phase + 1'b1;
                    if (final_eye && (proc == PROC_READ_EYE)) begin
                      byte_values <= shadow_now;
                      code_job(CODE_RD_VREF, 1'b0, BITS'(step_fail_bytes));
                    end
                  end
                  default: begin
                    state <= ST_DONE;
                  end
                endcase
              end

              // Vref scans
              PROC_READ_VREF, PROC_WRITE_VREF: begin
                unique case (phase)
                  4'd1: begin
                    eye.vref_begin <= 1'b1;
                    eye.vref_min_width <= proc_write ? cfg.write_min_width : cfg.read_min_width;
                    vref_current       <= (proc == PROC_READ_VREF) ?
                        (VREF_W + 1)'(cfg.read_vref_first) : (VREF_W + 1)'(cfg.write_vref_first);
                    vref_count         <= (proc == PROC_READ_VREF) ?
                        cfg.read_vref_count : cfg.write_vref_count;
                    phase <= phase + 1'b1;
                  end
                  4'd2: begin
                    if ((vref_count == '0) || vref_current[VREF_W]) begin
                      eye.vref_end <= 1'b1;
                      phase        <= 4'd6;
                    end else if (proc == PROC_READ_VREF) begin
                      all_values(CODE_W'(vref_current));
                      phase <= phase + 1'b1;
                      code_job(CODE_RD_VREF, 1'b0, BITS'(~byte_skip));
                    end else begin
                      svc_mode    <= MODE_VREF;
                      svc_partial <= (dram_mode == MODE_VREF);
                      svc_vref    <= {cfg.write_vref_range, vref_current[VREF_W-1:0]};
                      dram_mode   <= MODE_VREF;
                      phase       <= phase + 1'b1;
                      call(SVC_ENTER, ST_PHASE);
                    end
                  end
                  4'd3: begin
                    all_values('0);
                    phase <= phase + 1'b1;
                    sweep((proc == PROC_READ_VREF) ? SWEEP_READ_EYE : SWEEP_WRITE_EYE,
                          (proc == PROC_READ_VREF) ? POINT_MPR_READ : POINT_WRITE_READ,
                          sweep_points(DELAY_W, cfg.scan_step_log), cfg.scan_step_log, byte_skip);
                  end
                  4'd4: begin
                    state <= ST_RESULT;
                  end
                  4'd5: begin
                    eye.vref_point <= 1'b1;
                    eye.vref_value <= vref_current[VREF_W-1:0];
                    vref_current   <= vref_current + (VREF_W + 1)'(
                        (proc == PROC_READ_VREF) ? cfg.read_vref_step : cfg.write_vref_step);
                    vref_count <= vref_count - 1'b1;
                    phase <= 4'd2;
                  end
                  4'd6: begin
                    state <= ST_VREF_RESULT;
                  end
                  4'd7: begin
                    if (proc == PROC_READ_VREF) begin
                      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
                        byte_values[byte_index] <= eye.vref_byte_found[byte_index] ?
                            CODE_W'(eye.vref_byte_choice[byte_index]) : shadow_now[byte_index];
                      end
                      fail_record('0, ~eye.vref_byte_found & ~byte_skip);
                      step_fail_bytes <= ~eye.vref_byte_found & ~byte_skip;
                      byte_skip       <= byte_skip | (~eye.vref_byte_found & ~byte_skip);
                      phase           <= 4'd8;
                      code_job(CODE_RD_VREF, 1'b0, BITS'(~byte_skip));
                    end else begin
                      fail_record('0, eye.vref_rank_found ? '0 : ~byte_skip);
                      step_fail_bytes <= eye.vref_rank_found ? '0 : ~byte_skip;
                      if (!eye.vref_rank_found) begin
                        byte_skip <= '1;
                      end
                      phase <= 4'd8;
                    end
                  end

                  // The scan's eye sweeps moved the delays of a failing byte
                  4'd8: begin
                    byte_values <= shadow_delay;
                    phase       <= 4'd9;
                    code_job((proc == PROC_READ_VREF) ? CODE_RD_DQS : CODE_WR_DQ, 1'b0,
                             BITS'(step_fail_bytes));
                  end
                  4'd9: begin
                    phase <= 4'd10;
                    if (proc == PROC_WRITE_VREF) begin
                      svc_mode <= MODE_VREF;
                      svc_vref  <= eye.vref_rank_found ?
                          {cfg.write_vref_range, eye.vref_rank_choice} :
                          cfg.mode_register[6][VREF_W:0];
                      dram_mode <= MODE_NORMAL;
                      call(SVC_EXIT, ST_PHASE);
                    end
                  end
                  4'd10: begin
                    proc      <= (proc == PROC_READ_VREF) ? PROC_READ_EYE : PROC_WRITE_EYE;
                    phase     <= 4'd0;
                    min_apply <= 1'b1;
                    final_eye <= 1'b1;
                  end
                  default: begin
                    phase <= 4'd7;
                  end
                endcase
              end

              // Whole-CK select of the leveled delay
              default: begin
                unique case (phase)
                  4'd1: begin
                    all_values(WR_DQ_DEFAULT);
                    phase <= phase + 1'b1;
                    code_job(CODE_WR_DQ, 1'b0, BITS'(~byte_skip));
                  end
                  4'd2: begin
                    bits_mode <= BITS_ZERO;
                    phase     <= phase + 1'b1;
                    code_job(CODE_WR_DESKEW, 1'b1, active_bits);
                  end
                  4'd3: begin
                    byte_values <= shadow_now;
                    phase       <= phase + 1'b1;
                    sweep(SWEEP_FIRST, POINT_WRITE_READ, cycle_points, STEP_LOG_W'(CYCLE_STEP_LOG),
                          byte_skip);
                  end
                  4'd4: begin
                    state <= ST_RESULT;
                  end
                  4'd5: begin
                    fail_bytes_to_values(~cycle_fits() & ~byte_skip);
                    phase <= phase + 1'b1;
                    code_job(CODE_WL, 1'b0, BITS'(~byte_skip));
                  end

                  // A failing byte also gets back its write delay and deskews
                  4'd6: begin
                    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
                      byte_values[byte_index] <= step_fail_bytes[byte_index] ?
                          shadow_delay[byte_index] : WR_DQ_DEFAULT;
                    end
                    phase <= phase + 1'b1;
                    code_job(CODE_WR_DQ, 1'b0, BITS'(~entry_byte_skip));
                  end
                  4'd7: begin
                    bits_mode <= BITS_CYCLE;
                    phase     <= phase + 1'b1;
                    code_job(CODE_WR_DESKEW, 1'b1, entry_bits);
                  end
                  default: begin
                    state <= ST_DONE;
                  end
                endcase
              end
            endcase
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================


  function automatic logic [BYTES-1:0] cycle_fits();
    logic [BYTES-1:0] fits;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      fits[byte_index] = eye.byte_found[byte_index] &&
          (eye.byte_code[byte_index] <= code_max(CODE_WL));
    end
    return fits;
  endfunction

  // A failing byte is recorded, skipped from now on and keeps its old code
  task automatic fail_bytes_to_values(input logic [BYTES-1:0] fails);
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      byte_values[byte_index] <= fails[byte_index] ? shadow_now[byte_index] :
          eye.byte_code[byte_index];
    end
    fail_record('0, fails);
    step_fail_bytes <= fails;
    byte_skip       <= byte_skip | fails;
  endtask

endmodule
