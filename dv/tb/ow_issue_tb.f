rtl/pkg/ow_pkg.sv
rtl/if/ow_cfg_if.sv
rtl/if/ow_run_if.sv
rtl/if/ow_step_if.sv
rtl/if/ow_bist_axi_if.sv
rtl/if/ow_rret_if.sv
rtl/if/ow_werr_if.sv
-f rtl/lib/lib.f
-f dv/models/macros.f
rtl/cmp/ow_datagen.sv
-f rtl/issue/issue.f
rtl/checkers/ow_chk_handshake.sv
-f rtl/checkers/issue_chk.f
dv/tb/ow_issue_tb.sv
rtl/checkers/ow_formal_tracker.sv
rtl/checkers/ow_formal_issue_bind.sv
