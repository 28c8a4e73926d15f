rtl/pkg/ow_pkg.sv
rtl/if/ow_cfg_if.sv
rtl/if/ow_prog_if.sv
rtl/if/ow_seq_ctl_if.sv
rtl/if/ow_run_if.sv
rtl/if/ow_step_if.sv
rtl/if/ow_rret_if.sv
rtl/if/ow_rdec_if.sv
rtl/lib/ow_eb.sv
-f rtl/seq/seq.f
-f rtl/addr/addr.f
rtl/checkers/ow_chk_handshake.sv
rtl/checkers/ow_chk_queue.sv
rtl/checkers/ow_lib_chk_eb.sv
-f rtl/checkers/seq_chk.f
-f rtl/checkers/addr_chk.f
dv/tb/ow_seq_tb.sv
