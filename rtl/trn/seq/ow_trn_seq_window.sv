// ============================================================================
// ow_trn_seq_window.sv : write tracking windows
// ============================================================================

module ow_trn_seq_window
  import ow_trn_pkg::*;
  import ow_trn_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ow_trn_cfg_if.unit cfg,

    // Eligibility
    input  logic [RANKS-1:0] trackable,
    input  logic [RANKS-1:0] training,
    input  logic             run_busy,
    output logic             active,     // the window holds the DFI channels
    output logic             busy,

    // Ownership
    output logic request,
    input  logic granted,
    input  logic write_ready,
    input  logic refused,
    input  logic reads_pending,
    input  logic ops_idle,
    input  logic ops_empty,
    input  logic codes_settled,

    // Tracker
    ow_trn_window_if.seq window,
    input logic trained,
    input logic [RANK_W-1:0] trained_rank,
    input logic [BYTES-1:0][WIDTH_W-1:0] trained_half,

    // Emitter
    output logic                         job_valid,
    input  logic                         job_ready,
    output job_t                         job,
    output logic [BYTES-1:0][CODE_W-1:0] byte_values,

    // Eye unit
    output logic             sweep_begin,
    output logic             sweep_end,
    input  logic             point_done,
    input  logic [BYTES-1:0] point_pass,

    // Statistics
    output logic [15:0] windows_run,
    output logic [ 7:0] windows_skipped,
    output logic [ 7:0] skips_in_row,
    output logic        skip_event,

    // Bytes probed by the window in progress
    output logic [BYTES-1:0] probed
);

  localparam int unsigned PROBE_COLUMN = 8;
  localparam logic [STEP_W-1:0] WINDOW_STEP = '1;
  localparam int unsigned KEY_BURST_W = PATTERN_KEY_W - STEP_W - POINT_W;

  typedef enum logic [3:0] {
    W_IDLE,
    W_SETTLE,
    W_REQUEST,
    W_ACTIVATE,
    W_LEFT_CODES,
    W_LEFT_WRITE,
    W_LEFT_READ,
    W_LEFT_SENT,
    W_RIGHT_CODES,
    W_RIGHT_WRITE,
    W_RIGHT_READ,
    W_CLOSE,
    W_RESULTS,
    W_RESTORE,
    W_DRAIN,
    W_RELEASE
  } state_e;

  state_e                     state;
  logic   [             15:0] timer;
  logic                       due;
  logic   [        RANKS-1:0] eligible;
  logic   [       RANK_W-1:0] rank;
  logic   [       RANK_W-1:0] last_rank;
  logic   [       RANK_W-1:0] next_rank;
  logic   [        BYTES-1:0] bytes;
  logic   [PATTERN_KEY_W-1:0] key;
  logic                       left_seen;
  logic                       right_seen;

  assign eligible = cfg.track_enable ? (trackable & cfg.ranks_present & ~training &
      ~cfg.track_lock) : '0;
  assign busy = (state != W_IDLE);
  assign active = busy && (state != W_SETTLE);
  assign request = (state != W_IDLE) && (state != W_SETTLE) && (state != W_RELEASE);

  // Key of the left probe, the right one has burst 1
  assign key = {WINDOW_STEP, windows_run[POINT_W-1:0], KEY_BURST_W'(0)};

  // ==========================================================================
  // Interval
  // ==========================================================================
  // The counter holds at INTERVAL while a window is due and restarts when
  // the window requests the DFI.
  always_ff @(posedge clk) begin
    if (!rst_n || (cfg.window_interval == '0) || (eligible == '0)) begin
      timer <= '0;
    end else if (state == W_SETTLE) begin
      timer <= '0;
    end else if (!due) begin
      timer <= timer + 1'b1;
    end
  end

  assign due = (cfg.window_interval != '0) && (timer >= cfg.window_interval);

  // Round robin after the last window that ran
  always_comb begin
    next_rank = last_rank;
    for (int offset = RANKS; offset >= 1; offset--) begin
      if (eligible[RANK_W'(32'(last_rank)+offset)]) begin
        next_rank = RANK_W'(32'(last_rank) + offset);
      end
    end
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================
  always_comb begin
    job_valid     = 1'b0;
    job           = '0;
    job.rank      = rank;
    job.count     = VOTE_W'(1);
    job.key       = key;
    job.code_kind = CODE_WR_DQ;
    job.code_mask = BITS'(bytes);
    job.byte_mask = bytes;
    job.read_kind = READ_PROBE;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      byte_values[byte_index] = CODE_W'(window.probe_left[byte_index]);
    end

    unique case (state)
      W_ACTIVATE: begin
        job_valid      = 1'b1;
        job.kind       = JOB_OP;
        job.op.kind    = OP_ACT;
        job.op.rank    = rank;
        job.op.bg      = cfg.train_bg;
        job.op.bank    = cfg.train_bank;
        job.op.address = cfg.train_row;
      end
      W_LEFT_CODES: begin
        job_valid = window.latched;
        job.kind  = JOB_CODES;
      end
      W_LEFT_WRITE: begin
        job_valid = 1'b1;
        job.kind  = JOB_DATA;
        job.data  = DATA_WRITE;
      end
      W_LEFT_READ: begin
        job_valid = 1'b1;
        job.kind  = JOB_DATA;
        job.data  = DATA_READ;
      end
      W_RIGHT_CODES: begin
        job_valid = 1'b1;
        job.kind  = JOB_CODES;
        for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
          byte_values[byte_index] = CODE_W'(window.probe_right[byte_index]);
        end
      end
      W_RIGHT_WRITE, W_RIGHT_READ: begin
        job_valid  = 1'b1;
        job.kind   = JOB_DATA;
        job.data   = (state == W_RIGHT_WRITE) ? DATA_WRITE : DATA_READ;
        job.column = DFI_ADDR_W'(PROBE_COLUMN);
        job.key    = key + PATTERN_KEY_W'(2);
      end
      W_CLOSE: begin
        job_valid   = 1'b1;
        job.kind    = JOB_OP;
        job.op.kind = OP_PRE;
        job.op.rank = rank;
        job.op.bg   = cfg.train_bg;
        job.op.bank = cfg.train_bank;
      end
      W_RESTORE: begin
        job_valid = 1'b1;
        job.kind  = JOB_CODES;
        for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
          byte_values[byte_index] = CODE_W'(window.decided[byte_index]);
        end
      end
      default: job_valid = 1'b0;
    endcase
  end

  // ==========================================================================
  // Window sequence
  // ==========================================================================
  logic job_taken;
  logic enables_out;
  logic read_back;
  logic drain_now;

  assign job_taken   = job_valid && job_ready;
  assign enables_out = ops_idle && ops_empty && job_ready;
  assign read_back   = enables_out && !reads_pending;
  assign drain_now   = read_back && codes_settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= W_IDLE;
      rank      <= '0;
      last_rank <= RANK_W'(RANKS - 1);
      bytes     <= '0;
    end else begin
      unique case (state)
        W_IDLE: begin
          if (due && !run_busy && (eligible != '0)) begin
            rank  <= next_rank;
            state <= W_SETTLE;
          end
        end

        // Tracked bytes of the new rank settle in the tracker
        W_SETTLE: begin
          state <= W_REQUEST;
        end

        // A refused window leaves the rank for the next one
        W_REQUEST: begin
          bytes <= window.byte_ok;
          if (refused) begin
            state <= W_IDLE;
          end else if (granted && write_ready) begin
            last_rank <= rank;
            state     <= W_ACTIVATE;
          end
        end

        W_ACTIVATE: if (job_taken) state <= W_LEFT_CODES;

        // The left probes wait for the tracker to latch the centers, which
        // it does once no code waits in the code output register
        W_LEFT_CODES: if (job_taken) state <= W_LEFT_WRITE;

        W_LEFT_WRITE: if (job_taken) state <= W_LEFT_READ;
        W_LEFT_READ:  if (job_taken) state <= W_LEFT_SENT;

        // The right probe's codes wait until the left write's data enables
        // have left the command generator, which holds the left read until
        // the write data is out, so the read in the tag queue shows it. The
        // read still in flight does not depend on the write DQ delay.
        W_LEFT_SENT: begin
          if ((reads_pending || enables_out) && ops_empty && job_ready) begin
            state <= W_RIGHT_CODES;
          end
        end

        W_RIGHT_CODES: if (job_taken) state <= W_RIGHT_WRITE;
        W_RIGHT_WRITE: if (job_taken) state <= W_RIGHT_READ;
        W_RIGHT_READ: if (job_taken) state <= W_CLOSE;
        W_CLOSE: if (job_taken) state <= W_RESULTS;

        // Decided centers follow the result by one cycle
        W_RESULTS: begin
          if (right_seen) begin
            state <= W_RESTORE;
          end
        end
        W_RESTORE: begin
          if (job_taken) begin
            state <= W_DRAIN;
          end
        end

        W_DRAIN: begin
          if (drain_now) begin
            state <= W_RELEASE;
          end
        end

        default: begin
          if (!granted) begin
            state <= W_IDLE;
          end
        end
      endcase
    end
  end

  // Probe results, in the order of the reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_seen         <= 1'b0;
      right_seen        <= 1'b0;
      window.left_pass  <= '0;
      window.right_pass <= '0;
    end else if (state == W_ACTIVATE) begin
      left_seen  <= 1'b0;
      right_seen <= 1'b0;
    end else if (point_done && active) begin
      left_seen <= 1'b1;
      if (!left_seen) begin
        window.left_pass <= point_pass;
      end else begin
        window.right_pass <= point_pass;
        right_seen        <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Tracker and eye
  // ==========================================================================
  assign window.trained      = trained;
  assign window.trained_rank = trained_rank;
  assign window.trained_half = trained_half;
  assign probed              = bytes;
  assign window.rank         = rank;
  assign window.opened       = active && (state != W_REQUEST);
  assign window.result       = (state == W_RESULTS) && right_seen;
  assign window.skipped      = (state == W_REQUEST) && refused;
  assign sweep_begin         = (state == W_ACTIVATE) && job_taken;
  assign sweep_end           = window.result;

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows_run     <= '0;
      windows_skipped <= '0;
      skips_in_row    <= '0;
      skip_event      <= 1'b0;
    end else begin
      skip_event <= 1'b0;
      if (window.skipped) begin
        if (windows_skipped != '1) begin
          windows_skipped <= windows_skipped + 1'b1;
        end
        if (skips_in_row != '1) begin
          skips_in_row <= skips_in_row + 1'b1;
        end
        skip_event <= (cfg.skip_limit != '0) && (skips_in_row + 1'b1 == cfg.skip_limit);
      end else if ((state == W_DRAIN) && drain_now) begin
        windows_run  <= windows_run + 1'b1;
        skips_in_row <= '0;
      end
    end
  end

endmodule
