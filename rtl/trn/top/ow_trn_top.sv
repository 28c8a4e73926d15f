// ============================================================================
// ow_trn_top.sv : PHY training and drift tracking block
// ============================================================================

module ow_trn_top
  import ow_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ========================================================================
    // DFI from the controller
    // ========================================================================
    input  logic [PHASES*DFI_ADDR_W-1:0] ctl_dfi_address,
    input  logic [PHASES*DFI_BANK_W-1:0] ctl_dfi_bank,
    input  logic [  PHASES*DFI_BG_W-1:0] ctl_dfi_bg,
    input  logic [           PHASES-1:0] ctl_dfi_act_n,
    input  logic [     PHASES*RANKS-1:0] ctl_dfi_cs_n,
    input  logic [     PHASES*RANKS-1:0] ctl_dfi_cke,
    input  logic [     PHASES*RANKS-1:0] ctl_dfi_odt,
    input  logic [           PHASES-1:0] ctl_dfi_reset_n,
    input  logic [           PHASES-1:0] ctl_dfi_wrdata_en,
    input  logic [       DFI_DATA_W-1:0] ctl_dfi_wrdata,
    input  logic [       DFI_MASK_W-1:0] ctl_dfi_wrdata_mask,
    input  logic [           PHASES-1:0] ctl_dfi_rddata_en,
    output logic [       DFI_DATA_W-1:0] ctl_dfi_rddata,
    output logic [           PHASES-1:0] ctl_dfi_rddata_valid,
    input  logic                         ctl_dfi_init_start,
    output logic                         ctl_dfi_init_complete,
    input  logic                         ctl_dfi_ctrlupd_req,
    input  logic [   CTRLUPD_TYPE_W-1:0] ctl_dfi_ctrlupd_type,
    output logic                         ctl_dfi_ctrlupd_ack,
    output logic                         ctl_dfi_phyupd_req,
    output logic [    PHYUPD_TYPE_W-1:0] ctl_dfi_phyupd_type,
    input  logic                         ctl_dfi_phyupd_ack,
    output logic                         ctl_dfi_phymstr_req,
    output logic [            RANKS-1:0] ctl_dfi_phymstr_cs_state,
    output logic                         ctl_dfi_phymstr_state_sel,
    output logic [   PHYMSTR_TYPE_W-1:0] ctl_dfi_phymstr_type,
    input  logic                         ctl_dfi_phymstr_ack,

    // ========================================================================
    // DFI to the PHY
    // ========================================================================
    output logic [PHASES*DFI_ADDR_W-1:0] phy_dfi_address,
    output logic [PHASES*DFI_BANK_W-1:0] phy_dfi_bank,
    output logic [  PHASES*DFI_BG_W-1:0] phy_dfi_bg,
    output logic [           PHASES-1:0] phy_dfi_act_n,
    output logic [     PHASES*RANKS-1:0] phy_dfi_cs_n,
    output logic [     PHASES*RANKS-1:0] phy_dfi_cke,
    output logic [     PHASES*RANKS-1:0] phy_dfi_odt,
    output logic [           PHASES-1:0] phy_dfi_reset_n,
    output logic [           PHASES-1:0] phy_dfi_wrdata_en,
    output logic [       DFI_DATA_W-1:0] phy_dfi_wrdata,
    output logic [       DFI_MASK_W-1:0] phy_dfi_wrdata_mask,
    output logic [           PHASES-1:0] phy_dfi_rddata_en,
    input  logic [       DFI_DATA_W-1:0] phy_dfi_rddata,
    input  logic [           PHASES-1:0] phy_dfi_rddata_valid,
    output logic                         phy_dfi_init_start,
    input  logic                         phy_dfi_init_complete,
    output logic                         phy_dfi_ctrlupd_req,
    output logic [   CTRLUPD_TYPE_W-1:0] phy_dfi_ctrlupd_type,
    input  logic                         phy_dfi_ctrlupd_ack,
    input  logic                         phy_dfi_phyupd_req,
    input  logic [    PHYUPD_TYPE_W-1:0] phy_dfi_phyupd_type,
    output logic                         phy_dfi_phyupd_ack,

    // ========================================================================
    // Training sideband
    // ========================================================================
    input  logic [BYTES-1:0] phy_gate_sample,
    input  logic [BYTES-1:0] phy_phase_early,
    input  logic [BYTES-1:0] phy_phase_late,
    input  logic [BYTES-1:0] phy_gate_early,
    input  logic [BYTES-1:0] phy_gate_late,
    output logic [BYTES-1:0] phy_wl_strobe,
    input  logic [BYTES-1:0] phy_wl_sample,
    input  logic [BYTES-1:0] phy_wl_sample_valid,

    // ========================================================================
    // Code channel
    // ========================================================================
    output logic                    phy_code_valid,
    input  logic                    phy_code_ready,
    output logic [      RANK_W-1:0] phy_code_rank,
    output logic [ CODE_KIND_W-1:0] phy_code_kind,
    output logic [CODE_INDEX_W-1:0] phy_code_index,
    output logic [      CODE_W-1:0] phy_code_value,

    // ========================================================================
    // APB and interrupt
    // ========================================================================
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [          31:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq
);

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================
  ow_trn_cfg_if cfg ();
  ow_trn_run_if run ();
  ow_trn_stat_if stat ();
  ow_trn_access_if access ();
  ow_trn_own_if own ();
  ow_trn_op_if ops ();
  ow_trn_eye_if eye ();
  ow_trn_drive_if trainer ();
  ow_trn_epoch_if epochs ();
  ow_trn_read_if reads ();
  ow_trn_record_if record ();
  ow_trn_window_if window ();
  ow_trn_code_if code_sweep ();
  ow_trn_code_if code_step ();
  ow_trn_code_if code_override ();
  ow_trn_code_if code_phy ();
  ow_trn_applied_if code_applied ();
  ow_trn_master_if master ();

  logic override_buffered;
  logic override_spacing;

  // ==========================================================================
  // DFI fields by phase
  // ==========================================================================
  dfi_drive_t  ctl_drive;
  dfi_drive_t  phy_drive;
  read_flags_t phy_read_flags;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_phase
    assign ctl_drive.cmd[phase].address = ctl_dfi_address[phase*DFI_ADDR_W+:DFI_ADDR_W];
    assign ctl_drive.cmd[phase].bank = ctl_dfi_bank[phase*DFI_BANK_W+:DFI_BANK_W];
    assign ctl_drive.cmd[phase].bg = ctl_dfi_bg[phase*DFI_BG_W+:DFI_BG_W];
    assign ctl_drive.cmd[phase].act_n = ctl_dfi_act_n[phase];
    assign ctl_drive.cmd[phase].cs_n = ctl_dfi_cs_n[phase*RANKS+:RANKS];
    assign ctl_drive.cmd[phase].cke = ctl_dfi_cke[phase*RANKS+:RANKS];
    assign ctl_drive.cmd[phase].odt = ctl_dfi_odt[phase*RANKS+:RANKS];
    assign ctl_drive.cmd[phase].reset_n = ctl_dfi_reset_n[phase];

    assign phy_dfi_address[phase*DFI_ADDR_W+:DFI_ADDR_W] = phy_drive.cmd[phase].address;
    assign phy_dfi_bank[phase*DFI_BANK_W+:DFI_BANK_W] = phy_drive.cmd[phase].bank;
    assign phy_dfi_bg[phase*DFI_BG_W+:DFI_BG_W] = phy_drive.cmd[phase].bg;
    assign phy_dfi_act_n[phase] = phy_drive.cmd[phase].act_n;
    assign phy_dfi_cs_n[phase*RANKS+:RANKS] = phy_drive.cmd[phase].cs_n;
    assign phy_dfi_cke[phase*RANKS+:RANKS] = phy_drive.cmd[phase].cke;
    assign phy_dfi_odt[phase*RANKS+:RANKS] = phy_drive.cmd[phase].odt;
    assign phy_dfi_reset_n[phase] = phy_drive.cmd[phase].reset_n;
  end

  assign ctl_drive.wrdata_en        = ctl_dfi_wrdata_en;
  assign ctl_drive.wrdata           = ctl_dfi_wrdata;
  assign ctl_drive.wrdata_mask      = ctl_dfi_wrdata_mask;
  assign ctl_drive.rddata_en        = ctl_dfi_rddata_en;

  assign phy_dfi_wrdata_en          = phy_drive.wrdata_en;
  assign phy_dfi_wrdata             = phy_drive.wrdata;
  assign phy_dfi_wrdata_mask        = phy_drive.wrdata_mask;
  assign phy_dfi_rddata_en          = phy_drive.rddata_en;

  assign phy_read_flags.gate_sample = phy_gate_sample;
  assign phy_read_flags.phase_early = phy_phase_early;
  assign phy_read_flags.phase_late  = phy_phase_late;
  assign phy_read_flags.gate_early  = phy_gate_early;
  assign phy_read_flags.gate_late   = phy_gate_late;

  // ==========================================================================
  // Code channel
  // ==========================================================================
  assign phy_code_valid             = code_phy.valid;
  assign code_phy.ready             = phy_code_ready;
  assign phy_code_rank              = code_phy.code.rank;
  assign phy_code_kind              = code_phy.code.kind;
  assign phy_code_index             = code_phy.code.index;
  assign phy_code_value             = code_phy.code.value;

  // ==========================================================================
  // Registers
  // ==========================================================================
  ow_trn_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .cfg        (cfg.regs),
      .run        (run.regs),
      .stat       (stat.regs),
      .access     (access.regs),
      .override   (code_override.source),

      .override_spacing (override_spacing),
      .override_buffered(override_buffered)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  ow_trn_seq u_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .run    (run.seq),
      .own    (own.seq),
      .ops    (ops.source),
      .eye    (eye.seq),
      .sweep  (code_sweep.source),
      .record (record.source),
      .window (window.seq),
      .applied(code_applied.monitor),
      .master (master.seq)
  );

  // ==========================================================================
  // Command generator
  // ==========================================================================
  ow_trn_cmd u_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .ops    (ops.sink),
      .trainer(trainer.source)
  );

  // ==========================================================================
  // DFI path
  // ==========================================================================
  ow_trn_dfi u_dfi (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_drive            (ctl_drive),
      .ctl_rddata           (ctl_dfi_rddata),
      .ctl_rddata_valid     (ctl_dfi_rddata_valid),
      .ctl_init_start       (ctl_dfi_init_start),
      .ctl_init_complete    (ctl_dfi_init_complete),
      .ctl_ctrlupd_req      (ctl_dfi_ctrlupd_req),
      .ctl_ctrlupd_type     (ctl_dfi_ctrlupd_type),
      .ctl_ctrlupd_ack      (ctl_dfi_ctrlupd_ack),
      .ctl_phyupd_req       (ctl_dfi_phyupd_req),
      .ctl_phyupd_type      (ctl_dfi_phyupd_type),
      .ctl_phyupd_ack       (ctl_dfi_phyupd_ack),
      .ctl_phymstr_req      (ctl_dfi_phymstr_req),
      .ctl_phymstr_cs_state (ctl_dfi_phymstr_cs_state),
      .ctl_phymstr_state_sel(ctl_dfi_phymstr_state_sel),
      .ctl_phymstr_type     (ctl_dfi_phymstr_type),
      .ctl_phymstr_ack      (ctl_dfi_phymstr_ack),
      .phy_drive            (phy_drive),
      .phy_rddata           (phy_dfi_rddata),
      .phy_rddata_valid     (phy_dfi_rddata_valid),
      .phy_read_flags       (phy_read_flags),
      .phy_init_start       (phy_dfi_init_start),
      .phy_init_complete    (phy_dfi_init_complete),
      .phy_ctrlupd_req      (phy_dfi_ctrlupd_req),
      .phy_ctrlupd_type     (phy_dfi_ctrlupd_type),
      .phy_ctrlupd_ack      (phy_dfi_ctrlupd_ack),
      .phy_phyupd_req       (phy_dfi_phyupd_req),
      .phy_phyupd_type      (phy_dfi_phyupd_type),
      .phy_phyupd_ack       (phy_dfi_phyupd_ack),
      .phy_wl_strobe        (phy_wl_strobe),
      .cfg                  (cfg.unit),
      .own                  (own.dfi),
      .trainer              (trainer.sink),
      .epochs               (epochs.sink),
      .reads                (reads.source),
      .stat                 (stat.dfi)
  );

  // ==========================================================================
  // Eye unit
  // ==========================================================================
  ow_trn_eye u_eye (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg.unit),
      .eye            (eye.eye),
      .reads          (reads.sink),
      .wl_sample      (phy_wl_sample),
      .wl_sample_valid(phy_wl_sample_valid)
  );

  // ==========================================================================
  // Tracker
  // ==========================================================================
  ow_trn_track u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.unit),
      .reads    (reads.sink),
      .step     (code_step.source),
      .applied  (code_applied.monitor),
      .epochs   (epochs.source),
      .window   (window.track),
      .stat     (stat.track),
      .trackable(run.trackable),
      .training (run.training),
      .load     (run.load_ranks)
  );

  // ==========================================================================
  // Code channel and code store
  // ==========================================================================
  ow_trn_codes u_codes (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .sweep   (code_sweep.sink),
      .step    (code_step.sink),
      .override(code_override.sink),
      .phy     (code_phy.source),
      .applied (code_applied.codes),
      .record  (record.sink),
      .access  (access.codes),
      .master  (master.codes),

      .override_buffered(override_buffered),
      .override_spacing (override_spacing)
  );

endmodule
