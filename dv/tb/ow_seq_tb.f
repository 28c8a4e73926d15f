rtl/pkg/ow_pkg.sv
rtl/if/ow_cfg_if.sv
rtl/if/ow_prog_if.sv
rtl/if/ow_seq_ctl_if.sv
rtl/if/ow_run_if.sv
rtl/if/ow_step_if.sv
-f rtl/seq/seq.f
rtl/checkers/ow_chk_handshake.sv
-f rtl/checkers/seq_chk.f
dv/tb/ow_seq_tb.sv
